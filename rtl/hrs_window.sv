// ----------------------------------------------------------------------------
// hrs_window.sv : range window and chirp exponent alignment
// ----------------------------------------------------------------------------

module hrs_window
  import hrs_pkg::*;
#(
    parameter int N_LANES   = 2,
    parameter int LOG2_NMAX = 11
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       be_en,
    input  logic          [  N_SLOTS-1:0]              slot_window_bank,
    input  logic signed   [  N_SLOTS-1:0][  W_EXP-1:0] slot_exp_chirp,
    input  logic                                       win_in_valid,
    input  logic          [  N_LANES-1:0][ 2*W_BE-1:0] win_in_data,
    input  hrs_block_sb_t                              win_in_sb,
    output logic                                       win_out_valid,
    output logic          [  N_LANES-1:0][2*W_WIN-1:0] win_out_data,
    output hrs_block_sb_t                              win_out_sb,
    input  logic                                       win_host_en,
    input  logic                                       win_host_we,
    input  logic                                       win_host_bank,
    input  logic          [LOG2_NMAX-1:0]              win_host_addr,
    input  logic          [  W_WCOEF-1:0]              win_host_wdata,
    output logic          [  W_WCOEF-1:0]              win_host_rdata,
    // verilator lint_off UNUSEDSIGNAL
    // Only the bound checker reads the bank status.
    input  logic          [          1:0]              win_bank_busy
    // verilator lint_on UNUSEDSIGNAL
);

  // ==========================================================================
  // Pipeline layout
  // ==========================================================================

  // s1: table read, s2: table value, s3: partial products, s4: product,
  // s5: alignment shift, s6: rounding and saturation
  localparam int OUT_STAGE = 6;

  localparam int DEPTH = 2 ** LOG2_NMAX;
  // The table value and the sample are each split into two parts, so that
  // every product is at most 12 x 10 bits
  localparam int SPLIT = W_WCOEF / 2;
  localparam int VALUE_SPLIT = W_BE / 2;
  localparam int W_PART = VALUE_SPLIT + SPLIT + 2;
  localparam int W_PROD = W_BE + W_WCOEF;

  // The product is placed LEFT_MAX bits up and shifted right by t - 1 +
  // LEFT_MAX, clamped to [0, SHIFT_MAX]. Beyond either clamp the result is
  // already saturated or zero.
  localparam int LEFT_MAX = 32;
  localparam int W_WIDE = W_PROD + LEFT_MAX;
  localparam int SHIFT_MAX = W_WIDE;
  localparam int W_SHIFT = $clog2(SHIFT_MAX + 1);
  localparam int W_SHIFT_SUM = W_EXP + 3;
  localparam int WIN_FRAC = 17;

  // Above W_NARROW bits the rounded value always saturates
  localparam int W_NARROW = 32;
  localparam logic signed [W_NARROW:0] OUT_MAX = (W_NARROW + 1)'(2 ** (W_WIN - 1) - 1);

  // Rounded values above OUT_MAX or below -OUT_MAX, before rounding
  localparam logic signed [W_NARROW-1:0] ROUND_HIGH = W_NARROW'(2 * OUT_MAX + 1);
  localparam logic signed [W_NARROW-1:0] ROUND_LOW = W_NARROW'(-2 * OUT_MAX - 2);

  logic accept;

  assign accept = be_en && win_in_valid;

  // ==========================================================================
  // Sample index and table
  // ==========================================================================

  logic [LOG2_NMAX-1:0] sample_next;
  logic [LOG2_NMAX-1:0] sample_index;
  logic                 read_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_next <= '0;
    end else if (accept) begin
      sample_next <= sample_index + LOG2_NMAX'(1);
    end
  end

  assign sample_index = win_in_sb.first ? '0 : sample_next;
  assign read_bank = slot_window_bank[win_in_sb.slot];

  logic [W_WCOEF-1:0] bank_rdata  [2];
  logic               host_bank_q;

  // Chirp reads take the bank over a host access
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic data_read;
    logic host_access;

    assign data_read   = accept && read_bank == 1'(bank);
    assign host_access = win_host_en && win_host_bank == 1'(bank);

    hrs_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(W_WCOEF)
    ) u_table (
        .clk      (clk),
        .ram_en   (data_read || host_access),
        .ram_we   (host_access && win_host_we && !data_read),
        .ram_addr (data_read ? sample_index : win_host_addr),
        .ram_wdata(win_host_wdata),
        .ram_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_bank_q <= 1'b0;
    end else if (win_host_en) begin
      host_bank_q <= win_host_bank;
    end
  end

  assign win_host_rdata = bank_rdata[host_bank_q];

  // ==========================================================================
  // Alignment shift
  // ==========================================================================

  logic signed [      W_EXP-1:0] exp_chirp_in;
  logic signed [W_SHIFT_SUM-1:0] shift_sum;
  logic        [    W_SHIFT-1:0] shift_s1;
  logic        [    W_SHIFT-1:0] shift_s2;
  logic        [    W_SHIFT-1:0] shift_s3;
  logic        [    W_SHIFT-1:0] shift_s4;
  logic                          bank_s1;

  assign exp_chirp_in = slot_exp_chirp[win_in_sb.slot];

  // t - 1 + LEFT_MAX = WIN_FRAC - 1 + LEFT_MAX - e_b + exp_chirp
  assign shift_sum = W_SHIFT_SUM'(WIN_FRAC - 1 + LEFT_MAX) - W_SHIFT_SUM'(win_in_sb.exponent)
      + W_SHIFT_SUM'(exp_chirp_in);

  always_ff @(posedge clk) begin
    if (be_en) begin
      if (shift_sum < 0) begin
        shift_s1 <= '0;
      end else if (shift_sum > W_SHIFT_SUM'(SHIFT_MAX)) begin
        shift_s1 <= W_SHIFT'(SHIFT_MAX);
      end else begin
        shift_s1 <= W_SHIFT'(shift_sum);
      end
      bank_s1  <= read_bank;
      shift_s2 <= shift_s1;
      shift_s3 <= shift_s2;
      shift_s4 <= shift_s3;
    end
  end

  // ==========================================================================
  // Control pipeline
  // ==========================================================================

  logic          valid_s[1:OUT_STAGE];
  hrs_block_sb_t sb_s   [1:OUT_STAGE];
  hrs_block_sb_t sb_in;

  always_comb begin
    sb_in = win_in_sb;
    sb_in.exponent = exp_chirp_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= OUT_STAGE; k++) begin
        valid_s[k] <= 1'b0;
      end
    end else if (be_en) begin
      valid_s[1] <= win_in_valid;
      for (int k = 2; k <= OUT_STAGE; k++) begin
        valid_s[k] <= valid_s[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      sb_s[1] <= sb_in;
      for (int k = 2; k <= OUT_STAGE; k++) begin
        sb_s[k] <= sb_s[k-1];
      end
    end
  end

  assign win_out_valid = valid_s[OUT_STAGE];
  assign win_out_sb = sb_s[OUT_STAGE];

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // The table value is registered before the products, away from the RAM
  // output select
  logic        [W_WCOEF-1:0] window_s2;
  logic signed [    SPLIT:0] window_hi;
  logic signed [    SPLIT:0] window_lo;

  always_ff @(posedge clk) begin
    if (be_en) begin
      window_s2 <= bank_rdata[bank_s1];
    end
  end

  assign window_hi = {1'b0, window_s2[W_WCOEF-1:SPLIT]};
  assign window_lo = {1'b0, window_s2[SPLIT-1:0]};

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [            W_BE-1:0] value_s1;
      logic signed [            W_BE-1:0] value_s2;
      logic signed [W_BE-VALUE_SPLIT-1:0] value_hi;
      logic signed [       VALUE_SPLIT:0] value_lo;
      logic signed [          W_PART-1:0] product_hh_s3;
      logic signed [          W_PART-1:0] product_hl_s3;
      logic signed [          W_PART-1:0] product_lh_s3;
      logic signed [          W_PART-1:0] product_ll_s3;
      logic signed [          W_PROD-1:0] product_s4;
      logic signed [          W_WIDE-1:0] aligned;
      logic signed [          W_WIDE-1:0] aligned_s5;
      logic signed [        W_NARROW-1:0] narrow;
      logic signed [           W_WIN-1:0] rounded;
      logic                               over;
      logic signed [           W_WIN-1:0] out_s6;

      assign value_hi = value_s2[W_BE-1:VALUE_SPLIT];
      assign value_lo = {1'b0, value_s2[VALUE_SPLIT-1:0]};

      // Multiply
      always_ff @(posedge clk) begin
        if (be_en) begin
          value_s1 <= win_in_data[lane][part*W_BE+:W_BE];
          value_s2 <= value_s1;
          product_hh_s3 <= value_hi * window_hi;
          product_hl_s3 <= value_hi * window_lo;
          product_lh_s3 <= value_lo * window_hi;
          product_ll_s3 <= value_lo * window_lo;
          product_s4 <= (W_PROD'(product_hh_s3) <<< (VALUE_SPLIT + SPLIT)) +
              (W_PROD'(product_hl_s3) <<< VALUE_SPLIT) + (W_PROD'(product_lh_s3) <<< SPLIT) +
              W_PROD'(product_ll_s3);
        end
      end

      // Shift
      assign aligned = $signed({product_s4, LEFT_MAX'(0)}) >>> shift_s4;

      always_ff @(posedge clk) begin
        if (be_en) begin
          aligned_s5 <= aligned;
        end
      end

      // Round, (y + 1) >>> 1 after a shift by t - 1
      assign narrow = aligned_s5[W_NARROW-1:0];
      assign rounded = W_WIN'(((W_NARROW + 1)'(narrow) + (W_NARROW + 1)'(1)) >>> 1);
      assign over = aligned_s5[W_WIDE-1:W_NARROW-1] != '0 && aligned_s5[W_WIDE-1:W_NARROW-1] != '1;

      // Saturate. The limits are compared on the value before rounding, so
      // the compares run beside the add.
      always_ff @(posedge clk) begin
        if (be_en) begin
          if (over) begin
            out_s6 <= aligned_s5[W_WIDE-1] ? W_WIN'(-OUT_MAX) : W_WIN'(OUT_MAX);
          end else if (narrow >= ROUND_HIGH) begin
            out_s6 <= W_WIN'(OUT_MAX);
          end else if (narrow <= ROUND_LOW) begin
            out_s6 <= W_WIN'(-OUT_MAX);
          end else begin
            out_s6 <= rounded;
          end
        end
      end

      assign win_out_data[lane][part*W_WIN+:W_WIN] = out_s6;
    end
  end

endmodule

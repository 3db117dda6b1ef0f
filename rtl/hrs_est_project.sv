// ----------------------------------------------------------------------------
// hrs_est_project.sv : basis projection and energy accumulators
// ----------------------------------------------------------------------------

module hrs_est_project #(
    parameter int LOG2_NMAX = 11
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Residuals from the reference extractor
    input  logic                              ref_est_valid,
    input  logic        [LOG2_NMAX-1:0]       ref_est_index,
    input  logic signed [         31:0]       ref_est_residual,
    input  logic                              ref_est_done,
    input  logic        [         15:0]       ref_est_jumps,
    // Basis bank of the filling chirp and of the one after it, and whether
    // the bank had been written at the chirp's open
    input  logic                              queue_proj_bank,
    input  logic                              queue_proj_bank_next,
    input  logic                              queue_proj_written,
    input  logic                              queue_proj_written_next,
    // Basis table
    output logic                              proj_basis_rd_en,
    output logic                              proj_basis_rd_bank,
    output logic        [LOG2_NMAX-1:0]       proj_basis_rd_addr,
    input  logic signed [          7:0][17:0] tables_proj_basis,
    // Closed buffers and their read port
    output logic        [          1:0]       proj_dec_closed,
    output logic        [          1:0][15:0] proj_dec_jumps,
    input  logic                              dec_proj_read_buffer,
    input  logic        [          3:0]       dec_proj_read_row,
    output logic signed [         63:0]       proj_dec_read_value,
    input  logic                              dec_proj_release,
    input  logic                              dec_proj_release_buffer,
    output logic                              proj_fill_buffer
);

  localparam int N_BUFFERS = 2;
  localparam int N_BASIS = 8;
  localparam int N_ACC = N_BASIS + 1;
  localparam int ENERGY = N_BASIS;
  localparam int HALF_W = 32;
  localparam int PRODUCT_W = 50;
  localparam int SQUARE_W = 48;
  localparam int LEVEL_W = 24;
  localparam int LEVEL_SHIFT = 8;

  // ==========================================================================
  // Stage s0: chirp of the sample, basis read
  // ==========================================================================

  // A residual in the cycle of a chirp end belongs to the closing chirp,
  // unless it is sample 0, which only the next chirp can have there.
  // Chirps without a basis are not fitted, so they take no buffer and their
  // samples are not accumulated.
  logic                      to_next;
  logic                      fill_q;
  logic                      fill_next;
  logic                      sample_written;
  logic                      sample_add;
  logic                      sample_buffer;
  logic                      close_buffer;
  logic signed [  LEVEL_W:0] level_wide;
  logic signed [LEVEL_W-1:0] level;

  assign to_next = ref_est_done && ref_est_valid && ref_est_index == '0;
  assign close_buffer = ref_est_done && queue_proj_written;
  assign fill_next = close_buffer ? ~fill_q : fill_q;
  assign sample_written = to_next ? queue_proj_written_next : queue_proj_written;
  assign sample_add = ref_est_valid && sample_written;
  assign sample_buffer = to_next ? fill_next : fill_q;

  assign proj_basis_rd_en = sample_add;
  assign proj_basis_rd_bank = to_next ? queue_proj_bank_next : queue_proj_bank;
  assign proj_basis_rd_addr = ref_est_index;

  // Energy input, rnd(r, 8) saturated to 24 bits
  assign level_wide = (LEVEL_W + 1)'((33'(ref_est_residual) + 33'(2 ** (LEVEL_SHIFT - 1)))
                                     >>> LEVEL_SHIFT);
  always_comb begin
    if (level_wide > (LEVEL_W + 1)'(2 ** (LEVEL_W - 1) - 1)) begin
      level = LEVEL_W'(2 ** (LEVEL_W - 1) - 1);
    end else if (level_wide < -(LEVEL_W + 1)'(2 ** (LEVEL_W - 1) - 1)) begin
      level = -LEVEL_W'(2 ** (LEVEL_W - 1) - 1);
    end else begin
      level = LEVEL_W'(level_wide);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
    end else if (close_buffer) begin
      fill_q <= ~fill_q;
    end
  end

  assign proj_fill_buffer = fill_q;

  // ==========================================================================
  // Stage s1: basis word arrives
  // ==========================================================================

  logic                      valid_s1;
  logic                      buffer_s1;
  logic                      done_s1;
  logic                      done_buffer_s1;
  logic        [       15:0] jumps_s1;
  logic signed [       31:0] residual_s1;
  logic signed [LEVEL_W-1:0] level_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1       <= 1'b0;
      buffer_s1      <= 1'b0;
      done_s1        <= 1'b0;
      done_buffer_s1 <= 1'b0;
      jumps_s1       <= '0;
      residual_s1    <= '0;
      level_s1       <= '0;
    end else begin
      valid_s1 <= sample_add;
      done_s1  <= close_buffer;
      if (sample_add) begin
        buffer_s1   <= sample_buffer;
        residual_s1 <= ref_est_residual;
        level_s1    <= level;
      end
      if (close_buffer) begin
        done_buffer_s1 <= fill_q;
        jumps_s1       <= ref_est_jumps;
      end
    end
  end

  // ==========================================================================
  // Stage s2: basis word registered
  // ==========================================================================

  // The basis word leaves a flop before the multipliers, because the RAM's
  // output select and the bank select left no room for the first partial
  // products in the same cycle.
  logic signed [        7:0][17:0] basis_s2;
  logic                            valid_s2;
  logic                            buffer_s2;
  logic                            done_s2;
  logic                            done_buffer_s2;
  logic        [       15:0]       jumps_s2;
  logic signed [       31:0]       residual_s2;
  logic signed [LEVEL_W-1:0]       level_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis_s2       <= '0;
      valid_s2       <= 1'b0;
      buffer_s2      <= 1'b0;
      done_s2        <= 1'b0;
      done_buffer_s2 <= 1'b0;
      jumps_s2       <= '0;
      residual_s2    <= '0;
      level_s2       <= '0;
    end else begin
      valid_s2       <= valid_s1;
      buffer_s2      <= buffer_s1;
      done_s2        <= done_s1;
      done_buffer_s2 <= done_buffer_s1;
      jumps_s2       <= jumps_s1;
      if (valid_s1) begin
        basis_s2    <= tables_proj_basis;
        residual_s2 <= residual_s1;
        level_s2    <= level_s1;
      end
    end
  end

  // ==========================================================================
  // Stages s3 to s5: products
  // ==========================================================================

  logic signed [PRODUCT_W-1:0] product_s5[N_BASIS];
  logic signed [ SQUARE_W-1:0] square_s5;

  for (genvar k = 0; k < N_BASIS; k++) begin : g_basis_mult
    hrs_est_mult #(
        .A_W(32),
        .B_W(18)
    ) u_mult (
        .clk         (clk),
        .rst_n       (rst_n),
        .mult_en     (1'b1),
        .mult_a      (residual_s2),
        .mult_b      (basis_s2[k]),
        .mult_product(product_s5[k])
    );
  end

  hrs_est_mult #(
      .A_W(LEVEL_W),
      .B_W(LEVEL_W)
  ) u_square (
      .clk         (clk),
      .rst_n       (rst_n),
      .mult_en     (1'b1),
      .mult_a      (level_s2),
      .mult_b      (level_s2),
      .mult_product(square_s5)
  );

  // Control, matched to the multipliers
  logic        valid_s3;
  logic        buffer_s3;
  logic        done_s3;
  logic        done_buffer_s3;
  logic [15:0] jumps_s3;
  logic        valid_s4;
  logic        buffer_s4;
  logic        done_s4;
  logic        done_buffer_s4;
  logic [15:0] jumps_s4;
  logic        valid_s5;
  logic        buffer_s5;
  logic        done_s5;
  logic        done_buffer_s5;
  logic [15:0] jumps_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3       <= 1'b0;
      buffer_s3      <= 1'b0;
      done_s3        <= 1'b0;
      done_buffer_s3 <= 1'b0;
      jumps_s3       <= '0;
      valid_s4       <= 1'b0;
      buffer_s4      <= 1'b0;
      done_s4        <= 1'b0;
      done_buffer_s4 <= 1'b0;
      jumps_s4       <= '0;
      valid_s5       <= 1'b0;
      buffer_s5      <= 1'b0;
      done_s5        <= 1'b0;
      done_buffer_s5 <= 1'b0;
      jumps_s5       <= '0;
    end else begin
      valid_s3       <= valid_s2;
      buffer_s3      <= buffer_s2;
      done_s3        <= done_s2;
      done_buffer_s3 <= done_buffer_s2;
      jumps_s3       <= jumps_s2;
      valid_s4       <= valid_s3;
      buffer_s4      <= buffer_s3;
      done_s4        <= done_s3;
      done_buffer_s4 <= done_buffer_s3;
      jumps_s4       <= jumps_s3;
      valid_s5       <= valid_s4;
      buffer_s5      <= buffer_s4;
      done_s5        <= done_s4;
      done_buffer_s5 <= done_buffer_s4;
      jumps_s5       <= jumps_s4;
    end
  end

  // ==========================================================================
  // Stage s5: split accumulators
  // ==========================================================================

  // Each accumulator is a low half with its carry and a high half that takes
  // the carry one sample later, so no add is wider than 33 bits. A reader
  // adds the pending carry into the high half.
  logic        [N_BUFFERS-1:0][N_ACC-1:0][HALF_W-1:0] acc_low_q;
  logic        [N_BUFFERS-1:0][N_ACC-1:0][HALF_W-1:0] acc_high_q;
  logic        [N_BUFFERS-1:0][N_ACC-1:0]             acc_carry_q;
  logic        [N_BUFFERS-1:0]                        closed_q;
  logic        [N_BUFFERS-1:0][     15:0]             jumps_q;
  logic signed [    N_ACC-1:0][     63:0]             addend;

  always_comb begin
    for (int k = 0; k < N_BASIS; k++) begin
      addend[k] = 64'(product_s5[k]);
    end
    addend[ENERGY] = 64'($unsigned(square_s5));
  end

  for (genvar b = 0; b < N_BUFFERS; b++) begin : g_buffer
    logic clear;
    logic add;

    assign clear = dec_proj_release && dec_proj_release_buffer == b[0];
    assign add   = valid_s5 && buffer_s5 == b[0];

    for (genvar k = 0; k < N_ACC; k++) begin : g_acc
      logic [HALF_W-1:0] low_base;
      logic [HALF_W-1:0] high_base;
      logic              carry_base;
      logic [  HALF_W:0] low_sum;

      assign low_base   = clear ? '0 : acc_low_q[b][k];
      assign high_base  = clear ? '0 : acc_high_q[b][k];
      assign carry_base = clear ? 1'b0 : acc_carry_q[b][k];
      assign low_sum    = {1'b0, low_base} + {1'b0, addend[k][HALF_W-1:0]};

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_low_q[b][k]   <= '0;
          acc_high_q[b][k]  <= '0;
          acc_carry_q[b][k] <= 1'b0;
        end else if (add) begin
          acc_low_q[b][k]   <= low_sum[HALF_W-1:0];
          acc_carry_q[b][k] <= low_sum[HALF_W];
          acc_high_q[b][k]  <= high_base + addend[k][63:HALF_W] + HALF_W'(carry_base);
        end else if (clear) begin
          acc_low_q[b][k]   <= '0;
          acc_high_q[b][k]  <= '0;
          acc_carry_q[b][k] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        closed_q[b] <= 1'b0;
        jumps_q[b]  <= '0;
      end else if (done_s5 && done_buffer_s5 == b[0]) begin
        closed_q[b] <= 1'b1;
        jumps_q[b]  <= jumps_s5;
      end else if (clear) begin
        closed_q[b] <= 1'b0;
      end
    end
  end

  assign proj_dec_closed = closed_q;
  assign proj_dec_jumps  = jumps_q;

  // ==========================================================================
  // Read port
  // ==========================================================================

  logic [HALF_W-1:0] read_low;
  logic [HALF_W-1:0] read_high;
  logic              read_carry;
  logic [       3:0] read_row;

  assign read_row = dec_proj_read_row < 4'(N_ACC) ? dec_proj_read_row : 4'(ENERGY);
  assign read_low = acc_low_q[dec_proj_read_buffer][read_row];
  assign read_high = acc_high_q[dec_proj_read_buffer][read_row];
  assign read_carry = acc_carry_q[dec_proj_read_buffer][read_row];

  assign proj_dec_read_value = {read_high + HALF_W'(read_carry), read_low};

endmodule

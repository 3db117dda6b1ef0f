// ----------------------------------------------------------------------------
// hrs_cell_buffer.sv : Doppler row halves, power and row header
// ----------------------------------------------------------------------------

module hrs_cell_buffer
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  hrs_job_run_t   [   JOB_COPIES-1:0]               job_run,
    output logic                                             cell_dop_en,
    input  logic                                             fft_cell_valid,
    input  logic           [      N_LANES-1:0][2*W_DOUT-1:0] fft_cell_data,
    input  hrs_dop_sb_t                                      fft_cell_sb,
    output logic                                             cell_write_valid,
    output logic           [FP_AXI_DATA_W-1:0]               cell_write_data,
    output hrs_write_tag_t                                   cell_write_tag,
    input  logic                                             write_cell_ready
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int N_HALVES = 2;
  localparam int N_BANKS = FP_AXI_DATA_W / (2 * W_CELL);  // words per cell beat
  localparam int BANK_SEL_W = $clog2(N_BANKS);
  localparam int BEATS_PER_CELL = N_CHANNELS / N_BANKS;
  localparam int BEATS_PER_CELL_LOG2 = $clog2(BEATS_PER_CELL);
  localparam int CELL_W = $clog2(ROW_WORDS_PER_CHANNEL);
  localparam int BANK_DEPTH = ROW_WORDS_PER_CHANNEL * BEATS_PER_CELL;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int WORD_W = 2 * W_DOUT;
  localparam int POWER_W = POWER_EXP_W + POWER_MANT_W + BAND_W;
  localparam int POWER_PER_BEAT = FP_AXI_DATA_W / POWER_W;
  localparam int SLOT_W = $clog2(POWER_PER_BEAT);
  localparam int POWER_DEPTH = ROW_WORDS_PER_CHANNEL / POWER_PER_BEAT;
  localparam int POWER_ADDR_W = $clog2(POWER_DEPTH);
  localparam int N_COMP = 2 * N_LANES;
  localparam int HALF_W = W_DOUT / 2;
  localparam int QUARTER_W = HALF_W / 2;
  localparam int W_WIDE = 2 * W_DOUT;
  localparam int W_BITLEN = $clog2(W_POWER_SUM + 1);
  localparam int SUM_SPLIT = W_POWER_SUM / 2;
  localparam int LANE_HIGH_W = W_WIDE - SUM_SPLIT;
  localparam int TERM_CARRY_W = $clog2(N_LANES) + 1;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int TAG_W = $bits(hrs_write_tag_t);

  typedef logic [N_COMP-1:0][W_DOUT-1:0] comp_t;

  typedef struct packed {
    logic [COPY_W-1:0]        copy;
    logic [ROW_W-1:0]         row;
    logic [ND_LOG2_W-1:0]     log2n;
    logic signed [W_FEXP-1:0] exponent;
    logic                     read_error;
    logic                     job_last;
  } half_info_t;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_HEADER,
    READ_CELLS,
    READ_POWER
  } read_state_e;

  // ==========================================================================
  // Row halves, write pointer and flow control
  // ==========================================================================

  logic                      take;
  logic                      take_row_first;
  logic                      take_row_end;
  logic                      wr_half_q;
  logic       [N_HALVES-1:0] busy_q;
  logic       [N_HALVES-1:0] busy_next;
  logic       [N_HALVES-1:0] complete_q;
  logic       [N_HALVES-1:0] complete_set;
  logic       [N_HALVES-1:0] release_half;
  logic                      dop_en_q;
  half_info_t                half_info_q    [N_HALVES];
  logic       [  W_DOUT-1:0] half_peak_q    [N_HALVES];

  assign take           = dop_en_q && fft_cell_valid;
  assign take_row_first = take && fft_cell_sb.first && fft_cell_sb.vgroup == '0;
  assign take_row_end   = take && fft_cell_sb.last && fft_cell_sb.row_last;
  assign cell_dop_en    = dop_en_q;

  always_comb begin
    for (int h = 0; h < N_HALVES; h++) begin
      busy_next[h] = (busy_q[h] || (take_row_end && wr_half_q == 1'(h))) && !release_half[h];
    end
  end

  // The Doppler path stops in the clock after both halves have become busy,
  // so no bin is ever taken into a busy half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_half_q  <= 1'b0;
      busy_q     <= '0;
      complete_q <= '0;
      dop_en_q   <= 1'b1;
    end else begin
      busy_q     <= busy_next;
      complete_q <= (complete_q | complete_set) & ~release_half;
      dop_en_q   <= !(&busy_next);
      if (take_row_end) begin
        wr_half_q <= ~wr_half_q;
      end
    end
  end

  // Row sideband, kept from the first bin of the row
  always_ff @(posedge clk) begin
    for (int h = 0; h < N_HALVES; h++) begin
      if (take_row_first && wr_half_q == 1'(h)) begin
        half_info_q[h].copy       <= fft_cell_sb.copy;
        half_info_q[h].row        <= fft_cell_sb.row;
        half_info_q[h].log2n      <= fft_cell_sb.log2n;
        half_info_q[h].exponent   <= fft_cell_sb.exponent;
        half_info_q[h].read_error <= fft_cell_sb.read_error;
        half_info_q[h].job_last   <= fft_cell_sb.job_last;
      end
    end
  end

  // ==========================================================================
  // s0: bin taken
  // ==========================================================================

  logic  [CELL_W-1:0] cell_count_q;
  logic  [CELL_W-1:0] cell_index;
  logic               valid_s0;
  logic               half_s0;
  logic  [CELL_W-1:0] cell_s0;
  logic               first_block_s0;
  logic               last_block_s0;
  logic               row_first_s0;
  logic               row_end_s0;
  comp_t              data_s0;

  assign cell_index = fft_cell_sb.first ? '0 : cell_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_count_q <= '0;
      valid_s0     <= 1'b0;
    end else begin
      valid_s0 <= take;
      if (take) begin
        cell_count_q <= cell_index + CELL_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      half_s0        <= wr_half_q;
      cell_s0        <= cell_index;
      first_block_s0 <= fft_cell_sb.vgroup == '0;
      last_block_s0  <= fft_cell_sb.row_last;
      row_first_s0   <= fft_cell_sb.first && fft_cell_sb.vgroup == '0;
      row_end_s0     <= fft_cell_sb.last && fft_cell_sb.row_last;
      data_s0        <= fft_cell_data;
    end
  end

  // ==========================================================================
  // Cell RAMs, four banks a half
  // ==========================================================================

  // Word v of cell d is in bank v mod 4 at d C/4 + floor(v/4). The P lanes
  // of a bin are consecutive channels, so they fall into different banks
  // at one address. Every macro pin is driven from a port register, which
  // is loaded by the write side in the clock a bin is taken and by the read
  // side in the clock a read is issued. A half is never both written and
  // read, so the two never meet on one port.
  logic [   VGROUP_W+1:0]                          base_channel;
  logic [BANK_ADDR_W-1:0]                          write_addr;
  logic [    N_BANKS-1:0]                          write_bank;
  logic [    N_BANKS-1:0][ WORD_W-1:0]             write_word;
  logic [   N_HALVES-1:0]                          cell_read_en;
  logic [BANK_ADDR_W-1:0]                          read_index_q;
  logic [   N_HALVES-1:0][N_BANKS-1:0]             cell_port_en_q;
  logic [   N_HALVES-1:0][N_BANKS-1:0]             cell_port_we_q;
  logic [BANK_ADDR_W-1:0]                          cell_port_addr_q  [N_HALVES];
  logic [    N_BANKS-1:0][ WORD_W-1:0]             cell_port_wdata_q;
  logic [   N_HALVES-1:0][N_BANKS-1:0][WORD_W-1:0] cell_rdata;

  assign base_channel = (VGROUP_W + 2)'(fft_cell_sb.vgroup) * (VGROUP_W + 2)'(N_LANES);
  assign write_addr = (BANK_ADDR_W'(cell_index) << BEATS_PER_CELL_LOG2) |
      BANK_ADDR_W'(base_channel >> BANK_SEL_W);

  always_comb begin
    logic [BANK_SEL_W-1:0] lane_bank;
    write_bank = '0;
    write_word = '0;
    for (int l = 0; l < N_LANES; l++) begin
      lane_bank             = BANK_SEL_W'(base_channel) + BANK_SEL_W'(l);
      write_bank[lane_bank] = 1'b1;
      write_word[lane_bank] = fft_cell_data[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_port_en_q <= '0;
      cell_port_we_q <= '0;
    end else begin
      for (int h = 0; h < N_HALVES; h++) begin
        for (int b = 0; b < N_BANKS; b++) begin
          cell_port_we_q[h][b] <= take && wr_half_q == 1'(h) && write_bank[b];
          cell_port_en_q[h][b] <= (take && wr_half_q == 1'(h) && write_bank[b]) || cell_read_en[h];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < N_HALVES; h++) begin
      if (take && wr_half_q == 1'(h)) begin
        cell_port_addr_q[h] <= write_addr;
      end else if (cell_read_en[h]) begin
        cell_port_addr_q[h] <= read_index_q;
      end
    end
    if (take) begin
      cell_port_wdata_q <= write_word;
    end
  end

  for (genvar h = 0; h < N_HALVES; h++) begin : g_half
    for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
      hrs_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) u_cells (
          .clk      (clk),
          .ram_en   (cell_port_en_q[h][b]),
          .ram_we   (cell_port_we_q[h][b]),
          .ram_addr (cell_port_addr_q[h]),
          .ram_wdata(cell_port_wdata_q[b]),
          .ram_rdata(cell_rdata[h][b])
      );
    end
  end

  // ==========================================================================
  // s1: partial products of the squares and magnitudes
  // ==========================================================================

  // Each component x = xh 2^16 + xl, xh signed and xl unsigned, so that
  // x^2 = xh^2 2^32 + xh xl 2^17 + xl^2 from three half-width products.
  // The signed-by-unsigned xh xl is taken in two slices of xl, xh xl1 2^8 +
  // xh xl0, and summed in s2, so that no product in s1 is wider than 16 x 16.
  logic                             valid_s1;
  logic                             half_s1;
  logic        [        CELL_W-1:0] cell_s1;
  logic                             first_block_s1;
  logic                             last_block_s1;
  logic                             row_first_s1;
  logic                             row_end_s1;
  logic signed [      2*HALF_W-1:0] product_hh_s1     [N_COMP];
  logic signed [HALF_W+QUARTER_W:0] product_hl_high_s1[N_COMP];
  logic signed [HALF_W+QUARTER_W:0] product_hl_low_s1 [N_COMP];
  logic        [      2*HALF_W-1:0] product_ll_s1     [N_COMP];
  logic        [        W_DOUT-1:0] magnitude_s1      [N_COMP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      half_s1        <= half_s0;
      cell_s1        <= cell_s0;
      first_block_s1 <= first_block_s0;
      last_block_s1  <= last_block_s0;
      row_first_s1   <= row_first_s0;
      row_end_s1     <= row_end_s0;
      for (int c = 0; c < N_COMP; c++) begin
        product_hh_s1[c] <= signed'(data_s0[c][W_DOUT-1:HALF_W]) *
            signed'(data_s0[c][W_DOUT-1:HALF_W]);
        product_hl_high_s1[c] <= signed'(data_s0[c][W_DOUT-1:HALF_W]) *
            signed'({1'b0, data_s0[c][HALF_W-1:QUARTER_W]});
        product_hl_low_s1[c] <= signed'(data_s0[c][W_DOUT-1:HALF_W]) *
            signed'({1'b0, data_s0[c][QUARTER_W-1:0]});
        product_ll_s1[c] <= data_s0[c][HALF_W-1:0] * data_s0[c][HALF_W-1:0];
        magnitude_s1[c] <= data_s0[c][W_DOUT-1] ? W_DOUT'(-signed'(data_s0[c])) : data_s0[c];
      end
    end
  end

  // ==========================================================================
  // Power accumulator, one sum a cell
  // ==========================================================================

  logic                   acc_read_en;
  logic [W_POWER_SUM-1:0] acc_rdata;
  logic                   acc_write_en;
  logic [     CELL_W-1:0] cell_s6;
  logic [W_POWER_SUM-1:0] sum_s6;
  logic                   valid_s5;
  logic                   valid_s6;
  logic                   last_block_s6;

  // Cell d is read in s1 and written in s6. Its next access is at least
  // N_D >= 16 bins later, so the sum needs no bypass.
  assign acc_read_en  = valid_s1 && !first_block_s1;
  assign acc_write_en = valid_s6 && !last_block_s6;

  hrs_ram_1r1w #(
      .DEPTH(ROW_WORDS_PER_CHANNEL),
      .WIDTH(W_POWER_SUM)
  ) u_accumulator (
      .clk        (clk),
      .ram_wr_en  (acc_write_en),
      .ram_wr_addr(cell_s6),
      .ram_wr_data(sum_s6),
      .ram_rd_en  (acc_read_en),
      .ram_rd_addr(cell_s1),
      .ram_rd_data(acc_rdata)
  );

  // ==========================================================================
  // s2: partial products of I and Q summed, lane peaks
  // ==========================================================================

  logic                                   valid_s2;
  logic                                   half_s2;
  logic        [  CELL_W-1:0]             cell_s2;
  logic                                   first_block_s2;
  logic                                   last_block_s2;
  logic                                   row_first_s2;
  logic                                   row_end_s2;
  // I^2 + Q^2 = (hh_i + hh_q) 2^32 + (hl_i + hl_q) 2^17 + ll_i + ll_q
  logic signed [  2*HALF_W:0]             high_sum_s2    [N_LANES];
  logic signed [2*HALF_W+1:0]             cross_sum_s2   [N_LANES];
  logic        [  2*HALF_W:0]             low_sum_s2     [N_LANES];
  logic        [ N_LANES-1:0][W_DOUT-1:0] lane_peak_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      half_s2        <= half_s1;
      cell_s2        <= cell_s1;
      first_block_s2 <= first_block_s1;
      last_block_s2  <= last_block_s1;
      row_first_s2   <= row_first_s1;
      row_end_s2     <= row_end_s1;
      for (int l = 0; l < N_LANES; l++) begin
        high_sum_s2[l] <= (2 * HALF_W + 1)'(product_hh_s1[2*l]) +
            (2 * HALF_W + 1)'(product_hh_s1[2*l+1]);
        cross_sum_s2[l] <= (((2 * HALF_W + 2)'(product_hl_high_s1[2*l]) +
            (2 * HALF_W + 2)'(product_hl_high_s1[2*l+1])) <<< QUARTER_W) +
            (2 * HALF_W + 2)'(product_hl_low_s1[2*l]) +
            (2 * HALF_W + 2)'(product_hl_low_s1[2*l+1]);
        low_sum_s2[l] <= (2 * HALF_W + 1)'(product_ll_s1[2*l]) +
            (2 * HALF_W + 1)'(product_ll_s1[2*l+1]);
        lane_peak_s2[l] <= magnitude_s1[2*l] > magnitude_s1[2*l+1] ?
            magnitude_s1[2*l] : magnitude_s1[2*l+1];
      end
    end
  end

  // ==========================================================================
  // s3: lane power terms and bin peak
  // ==========================================================================

  logic                               valid_s3;
  logic                               half_s3;
  logic [     CELL_W-1:0]             cell_s3;
  logic                               last_block_s3;
  logic                               row_first_s3;
  logic                               row_end_s3;
  logic [    N_LANES-1:0][W_WIDE-1:0] lane_term_s3;
  logic [W_POWER_SUM-1:0]             acc_s3;
  logic [     W_DOUT-1:0]             peak_s3;
  logic [     W_DOUT-1:0]             peak_max;

  always_comb begin
    peak_max = lane_peak_s2[0];
    for (int l = 1; l < N_LANES; l++) begin
      if (lane_peak_s2[l] > peak_max) begin
        peak_max = lane_peak_s2[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  // The first block of a row starts its sums from zero
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      half_s3       <= half_s2;
      cell_s3       <= cell_s2;
      last_block_s3 <= last_block_s2;
      row_first_s3  <= row_first_s2;
      row_end_s3    <= row_end_s2;
      acc_s3        <= first_block_s2 ? '0 : acc_rdata;
      peak_s3       <= peak_max;
      for (int l = 0; l < N_LANES; l++) begin
        lane_term_s3[l] <= W_WIDE'((W_WIDE'(high_sum_s2[l]) <<< (2 * HALF_W)) +
                                   (W_WIDE'(cross_sum_s2[l]) <<< (HALF_W + 1)) +
                                   W_WIDE'(low_sum_s2[l]));
      end
    end
  end

  // ==========================================================================
  // s4: power term of the bin and row peak
  // ==========================================================================

  logic                                               valid_s4;
  logic                                               half_s4;
  logic [                CELL_W-1:0]                  cell_s4;
  logic                                               last_block_s4;
  logic                                               row_end_s4;
  logic [           W_POWER_SUM-1:0]                  acc_s4;
  logic [                W_DOUT-1:0]                  row_peak_q;
  logic [                W_DOUT-1:0]                  row_peak_next;

  // The lanes are summed at the split too: the low halves here, the high
  // halves with this carry in s5, because one 64-bit add after the s3
  // register misses the clock
  logic [             SUM_SPLIT-1:0]                  term_low_s4;
  logic [          TERM_CARRY_W-1:0]                  term_carry_s4;
  logic [               N_LANES-1:0][LANE_HIGH_W-1:0] lane_high_s4;
  logic [SUM_SPLIT+TERM_CARRY_W-1:0]                  term_low_sum;

  always_comb begin
    term_low_sum = '0;
    for (int l = 0; l < N_LANES; l++) begin
      term_low_sum = term_low_sum + (SUM_SPLIT + TERM_CARRY_W)'(lane_term_s3[l][SUM_SPLIT-1:0]);
    end
  end

  assign row_peak_next = row_first_s3 || peak_s3 > row_peak_q ? peak_s3 : row_peak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      half_s4                      <= half_s3;
      cell_s4                      <= cell_s3;
      last_block_s4                <= last_block_s3;
      row_end_s4                   <= row_end_s3;
      {term_carry_s4, term_low_s4} <= term_low_sum;
      for (int l = 0; l < N_LANES; l++) begin
        lane_high_s4[l] <= lane_term_s3[l][W_WIDE-1:SUM_SPLIT];
      end
      acc_s4     <= acc_s3;
      row_peak_q <= row_peak_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < N_HALVES; h++) begin
      if (valid_s3 && row_end_s3 && half_s3 == 1'(h)) begin
        half_peak_q[h] <= row_peak_next;
      end
    end
  end

  // ==========================================================================
  // s5, s6: power sum, low half first
  // ==========================================================================

  // The 72-bit sum is split over two clocks at SUM_SPLIT bits, with the
  // carry of the low half registered between them
  logic                             half_s5;
  logic [               CELL_W-1:0] cell_s5;
  logic                             last_block_s5;
  logic                             row_end_s5;
  logic [              SUM_SPLIT:0] sum_low_s5;
  logic [W_POWER_SUM-SUM_SPLIT-1:0] acc_high_s5;
  logic [W_POWER_SUM-SUM_SPLIT-1:0] term_high_s5;
  logic                             half_s6;
  logic                             row_end_s6;
  logic [W_POWER_SUM-SUM_SPLIT-1:0] term_high_sum;

  always_comb begin
    term_high_sum = (W_POWER_SUM - SUM_SPLIT)'(term_carry_s4);
    for (int l = 0; l < N_LANES; l++) begin
      term_high_sum = term_high_sum + (W_POWER_SUM - SUM_SPLIT)'(lane_high_s4[l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      half_s5 <= half_s4;
      cell_s5 <= cell_s4;
      last_block_s5 <= last_block_s4;
      row_end_s5 <= row_end_s4;
      sum_low_s5    <= (SUM_SPLIT + 1)'(acc_s4[SUM_SPLIT-1:0]) +
          (SUM_SPLIT + 1)'(term_low_s4);
      acc_high_s5 <= acc_s4[W_POWER_SUM-1:SUM_SPLIT];
      term_high_s5 <= term_high_sum;
    end
    if (valid_s5) begin
      half_s6 <= half_s5;
      cell_s6 <= cell_s5;
      last_block_s6 <= last_block_s5;
      row_end_s6 <= row_end_s5;
      sum_s6 <= {
        acc_high_s5 + term_high_s5 + (W_POWER_SUM - SUM_SPLIT)'(sum_low_s5[SUM_SPLIT]),
        sum_low_s5[SUM_SPLIT-1:0]
      };
    end
  end

  // ==========================================================================
  // s7, s8: power word of the last block
  // ==========================================================================

  logic                    valid_s7;
  logic                    half_s7;
  logic [      CELL_W-1:0] cell_s7;
  logic                    row_end_s7;
  logic [ W_POWER_SUM-1:0] sum_s7;
  logic [    W_BITLEN-1:0] bitlen_s7;
  logic [    W_BITLEN-1:0] sum_bitlen;
  logic                    valid_s8;
  logic                    half_s8;
  logic [      CELL_W-1:0] cell_s8;
  logic                    row_end_s8;
  logic [     POWER_W-1:0] power_s8;
  logic [    W_BITLEN-1:0] power_exp;
  logic [POWER_MANT_W-1:0] power_mantissa;

  always_comb begin
    sum_bitlen = '0;
    for (int i = 0; i < W_POWER_SUM; i++) begin
      if (sum_s6[i]) begin
        sum_bitlen = W_BITLEN'(i + 1);
      end
    end
  end

  assign power_exp = bitlen_s7 > W_BITLEN'(POWER_MANT_W) ? bitlen_s7 - W_BITLEN'(POWER_MANT_W) : '0;
  assign power_mantissa = POWER_MANT_W'(sum_s7 >> power_exp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6 && last_block_s6;
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6 && last_block_s6) begin
      half_s7    <= half_s6;
      cell_s7    <= cell_s6;
      row_end_s7 <= row_end_s6;
      sum_s7     <= sum_s6;
      bitlen_s7  <= sum_bitlen;
    end
    if (valid_s7) begin
      half_s8    <= half_s7;
      cell_s8    <= cell_s7;
      row_end_s8 <= row_end_s7;
      power_s8   <= {POWER_EXP_W'(power_exp), power_mantissa, BAND_W'(0)};
    end
  end

  // ==========================================================================
  // s9: power beats of eight cells
  // ==========================================================================

  logic [POWER_PER_BEAT-2:0][      POWER_W-1:0] power_gather_q;
  logic                                         power_write_s9;
  logic                                         power_half_s9;
  logic                                         power_row_end_s9;
  logic [  POWER_ADDR_W-1:0]                    power_addr_s9;
  logic [ FP_AXI_DATA_W-1:0]                    power_beat_s9;
  logic [      N_HALVES-1:0]                    power_write_en;
  logic [      N_HALVES-1:0]                    power_read_en;
  logic [      N_HALVES-1:0]                    power_read_q;
  logic [  POWER_ADDR_W-1:0]                    power_read_addr_q;
  logic [      N_HALVES-1:0][FP_AXI_DATA_W-1:0] power_rdata;
  logic [        SLOT_W-1:0]                    slot_s8;

  assign slot_s8 = cell_s8[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_write_s9 <= 1'b0;
    end else begin
      power_write_s9 <= valid_s8 && &slot_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8 && !(&slot_s8)) begin
      power_gather_q[slot_s8] <= power_s8;
    end
    if (valid_s8 && &slot_s8) begin
      power_half_s9    <= half_s8;
      power_row_end_s9 <= row_end_s8;
      power_addr_s9    <= POWER_ADDR_W'(cell_s8 >> SLOT_W);
      power_beat_s9    <= {power_s8, power_gather_q};
    end
  end

  // The row is complete once its last power beat is written
  for (genvar h = 0; h < N_HALVES; h++) begin : g_power
    assign power_write_en[h] = power_write_s9 && power_half_s9 == 1'(h);
    assign complete_set[h]   = power_write_en[h] && power_row_end_s9;

    hrs_ram_sp #(
        .DEPTH(POWER_DEPTH),
        .WIDTH(FP_AXI_DATA_W)
    ) u_power (
        .clk      (clk),
        .ram_en   (power_write_en[h] || power_read_q[h]),
        .ram_we   (power_write_en[h]),
        .ram_addr (power_write_en[h] ? power_addr_s9 : power_read_addr_q),
        .ram_wdata(power_beat_s9),
        .ram_rdata(power_rdata[h])
    );
  end

  // ==========================================================================
  // Read side
  // ==========================================================================

  read_state_e                     read_state_q;
  logic                            read_half_q;
  logic         [ BANK_ADDR_W-1:0] read_last_cell_q;
  logic         [POWER_ADDR_W-1:0] read_last_power_q;
  logic         [ OUT_COUNT_W-1:0] out_pending_q;
  logic                            read_start;
  logic                            read_issue;
  logic                            read_cell_last;
  logic                            read_power_last;
  logic                            out_push;
  logic                            out_pop;
  half_info_t                      read_info;
  // verilator lint_off UNUSEDSIGNAL
  // Only the header fields of the job are read
  hrs_job_run_t                    read_job;
  // verilator lint_on UNUSEDSIGNAL

  assign read_info       = half_info_q[read_half_q];
  assign read_job        = job_run[read_info.copy];
  assign read_start      = read_state_q == READ_IDLE && complete_q[read_half_q];
  assign read_issue      = read_state_q != READ_IDLE && out_pending_q != OUT_COUNT_W'(OUT_DEPTH);
  assign read_cell_last  = read_index_q == read_last_cell_q;
  assign read_power_last = POWER_ADDR_W'(read_index_q) == read_last_power_q;

  for (genvar h = 0; h < N_HALVES; h++) begin : g_read_en
    assign cell_read_en[h] = read_issue && read_state_q == READ_CELLS && read_half_q == 1'(h);
    assign power_read_en[h] = read_issue && read_state_q == READ_POWER && read_half_q == 1'(h);
    assign release_half[h]  = read_issue && read_state_q == READ_POWER && read_power_last &&
        read_half_q == 1'(h);
  end

  // The power read waits one clock, so that it meets the cell reads, whose
  // port registers take that clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_read_q <= '0;
    end else begin
      power_read_q <= power_read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (power_read_en != '0) begin
      power_read_addr_q <= POWER_ADDR_W'(read_index_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q      <= READ_IDLE;
      read_half_q       <= 1'b0;
      read_index_q      <= '0;
      read_last_cell_q  <= '0;
      read_last_power_q <= '0;
    end else begin
      case (read_state_q)
        READ_IDLE: begin
          if (read_start) begin
            read_state_q <= READ_HEADER;
            read_index_q <= '0;
            read_last_cell_q  <= BANK_ADDR_W'((1 << (int'(read_info.log2n) + BEATS_PER_CELL_LOG2)) - 1);
            read_last_power_q <= POWER_ADDR_W'((1 << (int'(read_info.log2n) - SLOT_W)) - 1);
          end
        end
        READ_HEADER: begin
          if (read_issue) begin
            read_state_q <= READ_CELLS;
          end
        end
        READ_CELLS: begin
          if (read_issue) begin
            read_state_q <= read_cell_last ? READ_POWER : READ_CELLS;
            read_index_q <= read_cell_last ? '0 : read_index_q + BANK_ADDR_W'(1);
          end
        end
        default: begin
          if (read_issue) begin
            read_state_q <= read_power_last ? READ_IDLE : READ_POWER;
            read_index_q <= read_power_last ? '0 : read_index_q + BANK_ADDR_W'(1);
            if (read_power_last) begin
              read_half_q <= ~read_half_q;
            end
          end
        end
      endcase
    end
  end

  // Reads in flight and beats queued, so a read is issued only into room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending_q <= '0;
    end else if (read_issue != out_pop) begin
      out_pending_q <= read_issue ? out_pending_q + OUT_COUNT_W'(1) : out_pending_q - OUT_COUNT_W'(1);
    end
  end

  // ==========================================================================
  // r1, r2: RAM read and beat formatting
  // ==========================================================================

  logic                               r1_valid_q;
  logic                               r1_half_q;
  hrs_write_tag_t                     r1_tag_q;
  logic           [FP_AXI_DATA_W-1:0] r1_header_q;
  logic                               r2_valid_q;
  logic                               r2_half_q;
  hrs_write_tag_t                     r2_tag_q;
  logic           [FP_AXI_DATA_W-1:0] r2_header_q;
  logic           [FP_AXI_DATA_W-1:0] header_beat;
  logic           [FP_AXI_DATA_W-1:0] cell_beat;
  logic           [FP_AXI_DATA_W-1:0] out_beat;
  logic signed    [       W_FEXP-1:0] row_exponent;
  logic           [        BIN_W-1:0] row_bin;
  hrs_write_tag_t                     read_tag;

  // Row header, Frame Processor Interface Datasheet, section 4.1
  assign row_exponent = half_peak_q[read_half_q] != '0 ? read_info.exponent : '0;
  assign row_bin = read_job.bin_first + read_job.bin_offset + BIN_W'(read_info.row);
  assign header_beat = {
    32'd0,
    30'd0,
    read_job.all_missing,
    read_info.read_error,
    16'd0,
    read_job.missing,
    32'(half_peak_q[read_half_q]),
    9'd0,
    read_job.log2b,
    read_job.slots,
    2'd0,
    read_job.mode,
    read_job.log2nd,
    row_exponent,
    21'd0,
    row_bin,
    16'(read_info.row),
    read_job.id,
    read_job.frame
  };

  always_comb begin
    read_tag = '0;
    read_tag.copy = read_info.copy;
    read_tag.row = read_info.row;
    read_tag.kind        = read_state_q == READ_HEADER ? WRITE_HEADER :
                           read_state_q == READ_CELLS ? WRITE_CELLS : WRITE_POWER;
    read_tag.region_last = read_state_q == READ_CELLS ? read_cell_last :
                           read_state_q == READ_POWER && read_power_last;
    read_tag.job_last = read_state_q == READ_POWER && read_power_last && read_info.job_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= read_issue;
      r2_valid_q <= r1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      r1_half_q <= read_half_q;
      r1_tag_q  <= read_tag;
    end
    if (read_issue && read_state_q == READ_HEADER) begin
      r1_header_q <= header_beat;
    end
    if (r1_valid_q) begin
      r2_half_q   <= r1_half_q;
      r2_tag_q    <= r1_tag_q;
      r2_header_q <= r1_header_q;
    end
  end

  // Cells are sign-extended to 32 bits, I in the low half of each word
  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      cell_beat[2*W_CELL*b+:W_CELL] = W_CELL'(signed'(cell_rdata[r2_half_q][b][W_DOUT-1:0]));
      cell_beat[2*W_CELL*b+W_CELL+:W_CELL] =
          W_CELL'(signed'(cell_rdata[r2_half_q][b][2*W_DOUT-1:W_DOUT]));
    end
  end

  always_comb begin
    case (r2_tag_q.kind)
      WRITE_HEADER: out_beat = r2_header_q;
      WRITE_CELLS:  out_beat = cell_beat;
      default:      out_beat = power_rdata[r2_half_q];
    endcase
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  logic [FP_AXI_DATA_W+TAG_W-1:0] out_head;
  logic                           out_empty;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic                           out_full;
  logic [        OUT_COUNT_W-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  assign out_push = r2_valid_q;
  assign out_pop  = cell_write_valid && write_cell_ready;

  hrs_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(FP_AXI_DATA_W + TAG_W)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (out_push),
      .fifo_push_data  ({r2_tag_q, out_beat}),
      .fifo_full       (out_full),
      // verilator lint_off PINCONNECTEMPTY
      // Room is counted ahead of the read
      .fifo_almost_full(),
      // verilator lint_on PINCONNECTEMPTY
      .fifo_pop        (out_pop),
      .fifo_pop_data   (out_head),
      .fifo_empty      (out_empty),
      .fifo_count      (out_count)
  );

  assign cell_write_valid = !out_empty;
  assign cell_write_data  = out_head[FP_AXI_DATA_W-1:0];
  assign cell_write_tag   = hrs_write_tag_t'(out_head[FP_AXI_DATA_W+:TAG_W]);

  // Elaboration checks
  if (N_CHANNELS % N_BANKS != 0 || N_CHANNELS % N_LANES != 0 || N_BANKS % N_LANES != 0 ||
      N_CHANNELS > FP_MAX_CHANNELS || N_LANES > FP_MAX_LANES ||
      POWER_PER_BEAT * POWER_W != FP_AXI_DATA_W) begin : g_bad_build
    $error("hrs_cell_buffer: N_CHANNELS or N_LANES outside the build rules");
  end

endmodule

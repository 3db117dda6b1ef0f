// ----------------------------------------------------------------------------
// hrs_cell_power.sv : cell buffer bin powers, row peak and power row
// ----------------------------------------------------------------------------

module hrs_cell_power
  import hrs_frame_pkg::*;
  import hrs_cell_pkg::*;
#(
    parameter int N_LANES = 2
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            cell_power_valid,
    input  hrs_cell_bin_t                                   cell_power_bin,
    input  logic           [     N_LANES-1:0][2*W_DOUT-1:0] cell_power_data,
    input  logic                                            band_power_acc_read,
    input  logic                                            band_power_acc_half,
    input  logic           [CELL_INDEX_W-1:0]               band_power_acc_addr,
    output logic           [ W_POWER_SUM-1:0]               power_band_acc_rdata,
    output logic                                            power_band_row_end,
    output logic                                            power_band_row_half,
    output logic                                            power_cell_peak_valid,
    output logic                                            power_cell_peak_half,
    output logic           [      W_DOUT-1:0]               power_cell_peak,
    output logic                                            power_cell_beat_valid,
    output hrs_cell_beat_t                                  power_cell_beat
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int N_COMP = 2 * N_LANES;
  localparam int HALF_W = W_DOUT / 2;
  localparam int QUARTER_W = HALF_W / 2;
  localparam int W_WIDE = 2 * W_DOUT;
  localparam int LANE_HIGH_W = W_WIDE - SUM_SPLIT;
  localparam int TERM_CARRY_W = $clog2(N_LANES) + 1;

  typedef logic [N_COMP-1:0][W_DOUT-1:0] comp_t;

  // ==========================================================================
  // s0: bin taken
  // ==========================================================================

  logic          valid_s0;
  hrs_cell_bin_t bin_s0;
  comp_t         data_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= cell_power_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_power_valid) begin
      bin_s0  <= cell_power_bin;
      data_s0 <= cell_power_data;
    end
  end

  // ==========================================================================
  // s1: partial products of the squares and magnitudes
  // ==========================================================================

  // Each component x = xh 2^16 + xl, xh signed and xl unsigned, so that
  // x^2 = xh^2 2^32 + xh xl 2^17 + xl^2 from three half-width products.
  // The signed-by-unsigned xh xl is taken in two slices of xl, xh xl1 2^8 +
  // xh xl0, and summed in s2, so that no product in s1 is wider than 16 x 16.
  logic                               valid_s1;
  hrs_cell_bin_t                      bin_s1;
  logic signed   [      2*HALF_W-1:0] product_hh_s1     [N_COMP];
  logic signed   [HALF_W+QUARTER_W:0] product_hl_high_s1[N_COMP];
  logic signed   [HALF_W+QUARTER_W:0] product_hl_low_s1 [N_COMP];
  logic          [      2*HALF_W-1:0] product_ll_s1     [N_COMP];
  logic          [        W_DOUT-1:0] magnitude_s1      [N_COMP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      bin_s1 <= bin_s0;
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
  // Power accumulators, one a half
  // ==========================================================================

  // Bin m of a row is read in s1 and written in s6. Its next access is at
  // least N_D >= 16 bins later, so the sum needs no bypass. A DDMA row
  // writes its last block back too, and the band choice then reads the
  // bin powers of the finished half while the next row sums into the other.
  logic                                              valid_s5;
  logic                                              valid_s6;
  hrs_cell_bin_t                                     bin_s6;
  logic          [W_POWER_SUM-1:0]                   sum_s6;
  logic          [CELL_HALVES-1:0]                   acc_read_en;
  logic          [CELL_HALVES-1:0]                   acc_band_read;
  logic          [CELL_HALVES-1:0][CELL_INDEX_W-1:0] acc_read_addr;
  logic          [CELL_HALVES-1:0]                   acc_write_en;
  logic          [CELL_HALVES-1:0][ W_POWER_SUM-1:0] acc_rdata;
  logic                                              band_half_q;
  logic                                              half_s2;

  for (genvar h = 0; h < CELL_HALVES; h++) begin : g_acc
    assign acc_band_read[h] = band_power_acc_read && band_power_acc_half == 1'(h);
    assign acc_read_en[h] = acc_band_read[h] ||
        (valid_s1 && !bin_s1.first_block && bin_s1.half == 1'(h));
    assign acc_read_addr[h] = acc_band_read[h] ? band_power_acc_addr : bin_s1.index;
    assign acc_write_en[h] = valid_s6 && (!bin_s6.last_block || bin_s6.ddma) &&
        bin_s6.half == 1'(h);

    hrs_ram_1r1w #(
        .DEPTH(ROW_WORDS_PER_CHANNEL),
        .WIDTH(W_POWER_SUM)
    ) u_accumulator (
        .clk        (clk),
        .ram_wr_en  (acc_write_en[h]),
        .ram_wr_addr(bin_s6.index),
        .ram_wr_data(sum_s6),
        .ram_rd_en  (acc_read_en[h]),
        .ram_rd_addr(acc_read_addr[h]),
        .ram_rd_data(acc_rdata[h])
    );
  end

  always_ff @(posedge clk) begin
    if (band_power_acc_read) begin
      band_half_q <= band_power_acc_half;
    end
  end

  assign power_band_acc_rdata = acc_rdata[band_half_q];

  // ==========================================================================
  // s2: partial products of I and Q summed, lane peaks
  // ==========================================================================

  logic                                     valid_s2;
  hrs_cell_bin_t                            bin_s2;
  // I^2 + Q^2 = (hh_i + hh_q) 2^32 + (hl_i + hl_q) 2^17 + ll_i + ll_q
  logic signed   [  2*HALF_W:0]             high_sum_s2  [N_LANES];
  logic signed   [2*HALF_W+1:0]             cross_sum_s2 [N_LANES];
  logic          [  2*HALF_W:0]             low_sum_s2   [N_LANES];
  logic          [ N_LANES-1:0][W_DOUT-1:0] lane_peak_s2;

  assign half_s2 = bin_s2.half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      bin_s2 <= bin_s1;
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

  logic                                        valid_s3;
  hrs_cell_bin_t                               bin_s3;
  logic          [    N_LANES-1:0][W_WIDE-1:0] lane_term_s3;
  logic          [W_POWER_SUM-1:0]             acc_s3;
  logic          [     W_DOUT-1:0]             peak_s3;
  logic          [     W_DOUT-1:0]             peak_max;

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
      bin_s3  <= bin_s2;
      acc_s3  <= bin_s2.first_block ? '0 : acc_rdata[half_s2];
      peak_s3 <= peak_max;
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

  logic                                                        valid_s4;
  hrs_cell_bin_t                                               bin_s4;
  logic          [           W_POWER_SUM-1:0]                  acc_s4;
  logic          [                W_DOUT-1:0]                  row_peak_q;
  logic          [                W_DOUT-1:0]                  row_peak_next;

  // The lanes are summed at the split too: the low halves here, the high
  // halves with this carry in s5, because one 64-bit add after the s3
  // register misses the clock
  logic          [             SUM_SPLIT-1:0]                  term_low_s4;
  logic          [          TERM_CARRY_W-1:0]                  term_carry_s4;
  logic          [               N_LANES-1:0][LANE_HIGH_W-1:0] lane_high_s4;
  logic          [SUM_SPLIT+TERM_CARRY_W-1:0]                  term_low_sum;

  always_comb begin
    term_low_sum = '0;
    for (int l = 0; l < N_LANES; l++) begin
      term_low_sum = term_low_sum + (SUM_SPLIT + TERM_CARRY_W)'(lane_term_s3[l][SUM_SPLIT-1:0]);
    end
  end

  assign row_peak_next = bin_s3.row_first || peak_s3 > row_peak_q ? peak_s3 : row_peak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      bin_s4                       <= bin_s3;
      {term_carry_s4, term_low_s4} <= term_low_sum;
      for (int l = 0; l < N_LANES; l++) begin
        lane_high_s4[l] <= lane_term_s3[l][W_WIDE-1:SUM_SPLIT];
      end
      acc_s4     <= acc_s3;
      row_peak_q <= row_peak_next;
    end
  end

  assign power_cell_peak_valid = valid_s3 && bin_s3.row_end;
  assign power_cell_peak_half  = bin_s3.half;
  assign power_cell_peak       = row_peak_next;

  // ==========================================================================
  // s5, s6: power sum, low half first
  // ==========================================================================

  // The 72-bit sum is split over two clocks at SUM_SPLIT bits, with the
  // carry of the low half registered between them
  hrs_cell_bin_t                  bin_s5;
  logic          [   SUM_SPLIT:0] sum_low_s5;
  logic          [SUM_HIGH_W-1:0] acc_high_s5;
  logic          [SUM_HIGH_W-1:0] term_high_s5;
  logic          [SUM_HIGH_W-1:0] term_high_sum;

  always_comb begin
    term_high_sum = SUM_HIGH_W'(term_carry_s4);
    for (int l = 0; l < N_LANES; l++) begin
      term_high_sum = term_high_sum + SUM_HIGH_W'(lane_high_s4[l]);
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
      bin_s5       <= bin_s4;
      sum_low_s5   <= (SUM_SPLIT + 1)'(acc_s4[SUM_SPLIT-1:0]) + (SUM_SPLIT + 1)'(term_low_s4);
      acc_high_s5  <= acc_s4[W_POWER_SUM-1:SUM_SPLIT];
      term_high_s5 <= term_high_sum;
    end
    if (valid_s5) begin
      bin_s6 <= bin_s5;
      sum_s6 <= {
        acc_high_s5 + term_high_s5 + SUM_HIGH_W'(sum_low_s5[SUM_SPLIT]), sum_low_s5[SUM_SPLIT-1:0]
      };
    end
  end

  // The band choice starts on a DDMA row once its last sum is written
  assign power_band_row_end  = valid_s6 && bin_s6.row_end && bin_s6.ddma;
  assign power_band_row_half = bin_s6.half;

  // ==========================================================================
  // s7, s8: power word of the last block, plain and TDM rows
  // ==========================================================================

  logic                               valid_s7;
  hrs_cell_bin_t                      bin_s7;
  logic          [   W_POWER_SUM-1:0] sum_s7;
  logic          [POWER_BITLEN_W-1:0] bitlen_s7;
  logic                               valid_s8;
  // verilator lint_off UNUSEDSIGNAL
  // The block flags are not needed past s7
  hrs_cell_bin_t                      bin_s8;
  // verilator lint_on UNUSEDSIGNAL
  logic          [  POWER_WORD_W-1:0] power_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6 && bin_s6.last_block && !bin_s6.ddma;
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6 && bin_s6.last_block && !bin_s6.ddma) begin
      bin_s7    <= bin_s6;
      sum_s7    <= sum_s6;
      bitlen_s7 <= power_bitlen(sum_s6);
    end
    if (valid_s7) begin
      bin_s8   <= bin_s7;
      power_s8 <= power_word(sum_s7, bitlen_s7, BAND_W'(0));
    end
  end

  // ==========================================================================
  // s9: power beats of eight cells
  // ==========================================================================

  logic [POWER_PER_BEAT-2:0][POWER_WORD_W-1:0] power_gather_q;
  logic                                        power_write_s9;
  logic [  POWER_SLOT_W-1:0]                   slot_s8;

  assign slot_s8 = bin_s8.index[POWER_SLOT_W-1:0];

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
      power_cell_beat.half    <= bin_s8.half;
      power_cell_beat.row_end <= bin_s8.row_end;
      power_cell_beat.addr    <= POWER_ADDR_W'(bin_s8.index >> POWER_SLOT_W);
      power_cell_beat.data    <= {power_s8, power_gather_q};
    end
  end

  assign power_cell_beat_valid = power_write_s9;

endmodule

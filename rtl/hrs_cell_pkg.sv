// ----------------------------------------------------------------------------
// hrs_cell_pkg.sv : cell buffer records and power word arithmetic
// ----------------------------------------------------------------------------

package hrs_cell_pkg;

  import hrs_frame_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CELL_HALVES = 2;
  localparam int CELL_INDEX_W = $clog2(ROW_WORDS_PER_CHANNEL);  // bin or cell of a row
  localparam int POWER_WORD_W = POWER_EXP_W + POWER_MANT_W + BAND_W;
  localparam int POWER_PER_BEAT = FP_AXI_DATA_W / POWER_WORD_W;
  localparam int POWER_SLOT_W = $clog2(POWER_PER_BEAT);
  localparam int POWER_DEPTH = ROW_WORDS_PER_CHANNEL / POWER_PER_BEAT;
  localparam int POWER_ADDR_W = $clog2(POWER_DEPTH);
  localparam int POWER_BITLEN_W = $clog2(W_POWER_SUM + 1);
  localparam int SUM_SPLIT = W_POWER_SUM / 2;
  localparam int SUM_HIGH_W = W_POWER_SUM - SUM_SPLIT;
  localparam int MAX_BANDS = 1 << LOG2B_MAX;
  localparam int BAND_CELLS = ROW_WORDS_PER_CHANNEL >> LOG2B_MIN;  // W of the smallest B
  localparam int BAND_CELL_W = $clog2(BAND_CELLS);

  // ==========================================================================
  // Records
  // ==========================================================================

  // Row kept with a half, from the sideband of its first bin
  typedef struct packed {
    logic [COPY_W-1:0]        copy;
    logic [ROW_W-1:0]         row;
    logic [ND_LOG2_W-1:0]     log2n;
    logic signed [W_FEXP-1:0] exponent;
    logic                     read_error;
    logic                     job_last;
  } hrs_cell_row_t;

  // Bin taken by the write side
  typedef struct packed {
    logic                    half;
    logic [CELL_INDEX_W-1:0] index;        // bin of the block
    logic                    first_block;  // the row's first block, sums start from zero
    logic                    last_block;   // the row's last block
    logic                    row_first;    // first bin of the row
    logic                    row_end;      // last bin of the row
    logic                    ddma;
  } hrs_cell_bin_t;

  // Power beat of eight cells for a half's power RAM
  typedef struct packed {
    logic                     half;
    logic [POWER_ADDR_W-1:0]  addr;
    logic                     row_end;  // last beat, the row is complete
    logic [FP_AXI_DATA_W-1:0] data;
  } hrs_cell_beat_t;

  // ==========================================================================
  // Power word, Frame Processor Interface Datasheet, section 3.7
  // ==========================================================================

  function automatic logic [POWER_BITLEN_W-1:0] power_bitlen(input logic [W_POWER_SUM-1:0] sum);
    logic [POWER_BITLEN_W-1:0] bits;
    bits = '0;
    for (int i = 0; i < W_POWER_SUM; i++) begin
      if (sum[i]) begin
        bits = POWER_BITLEN_W'(i + 1);
      end
    end
    return bits;
  endfunction

  function automatic logic [POWER_WORD_W-1:0] power_word(input logic [W_POWER_SUM-1:0] sum,
                                                         input logic [POWER_BITLEN_W-1:0] bits,
                                                         input logic [BAND_W-1:0] band);
    logic [POWER_BITLEN_W-1:0] exponent;
    exponent = bits > POWER_BITLEN_W'(POWER_MANT_W) ? bits - POWER_BITLEN_W'(POWER_MANT_W) : '0;
    return {POWER_EXP_W'(exponent), POWER_MANT_W'(sum >> exponent), band};
  endfunction

  // Compare of two sums, the halves at once so the carry chain stays at
  // SUM_SPLIT bits
  function automatic logic sum_less(input logic [W_POWER_SUM-1:0] a,
                                    input logic [W_POWER_SUM-1:0] b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = a[W_POWER_SUM-1:SUM_SPLIT] < b[W_POWER_SUM-1:SUM_SPLIT];
    high_equal = a[W_POWER_SUM-1:SUM_SPLIT] == b[W_POWER_SUM-1:SUM_SPLIT];
    low_less   = a[SUM_SPLIT-1:0] < b[SUM_SPLIT-1:0];
    return high_less || (high_equal && low_less);
  endfunction

endpackage

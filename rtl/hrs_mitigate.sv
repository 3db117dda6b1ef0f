// ----------------------------------------------------------------------------
// hrs_mitigate.sv : interference detection and repair on the back end
// ----------------------------------------------------------------------------

module hrs_mitigate
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2
) (
    input  logic                                                clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples the reset in its disable conditions, which
    // counts as a synchronous use beside the asynchronous flop resets.
    input  logic                                                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                                be_en,
    // verilator lint_off UNUSEDSIGNAL
    // Only the chirp length and the mitigation settings of a slot are read.
    input  hrs_slot_t      [N_SLOTS-1:0]                        mit_in_slots,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                mit_in_valid,
    input  hrs_cbuf_word_t [N_LANES-1:0]                        mit_in_data,
    input  hrs_block_sb_t                                       mit_in_sb,
    output logic                                                mit_out_valid,
    output hrs_cbuf_word_t [N_LANES-1:0]                        mit_out_data,
    output hrs_block_sb_t                                       mit_out_sb,
    output logic           [N_SLOTS-1:0][MAX_CHANNELS-1:0][7:0] mit_dma_bursts
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int ENTRIES = N_CHANNELS / N_LANES;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int DETECT_STAGES = 5;
  localparam int DELAY = 128;
  localparam int DELAY_W = $clog2(DELAY);
  localparam int REPAIR_STAGES = 4;
  localparam int SB_W = $bits(hrs_block_sb_t);
  localparam int WORD_W = $bits(hrs_cbuf_word_t);
  localparam int LINE_W = SB_W + N_LANES * WORD_W;

  if (N_CHANNELS % N_LANES != 0 || ENTRIES < 2) begin : g_channel_check
    $error("hrs_mitigate: N_CHANNELS must be a multiple of N_LANES, two groups at least");
  end

  // ==========================================================================
  // Block settings and sample index
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // The record is shared, only the chirp length and mitigation are read
  hrs_chirp_rec_t               record_in;
  // verilator lint_on UNUSEDSIGNAL
  logic           [INDEX_W-1:0] index_q;
  logic           [INDEX_W-1:0] index_in;
  logic           [ENTRY_W-1:0] entry_in;

  assign record_in = mit_in_slots[mit_in_sb.slot].rec;
  assign index_in  = mit_in_sb.first ? '0 : index_q;
  assign entry_in  = ENTRY_W'(mit_in_sb.group);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (be_en && mit_in_valid) begin
      index_q <= index_in + 1'b1;
    end
  end

  // ==========================================================================
  // Sideband through the detector stages
  // ==========================================================================

  logic          valid_d[1:DETECT_STAGES];
  hrs_block_sb_t sb_d   [1:DETECT_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= DETECT_STAGES; k++) begin
        valid_d[k] <= 1'b0;
      end
    end else if (be_en) begin
      valid_d[1] <= mit_in_valid;
      for (int k = 2; k <= DETECT_STAGES; k++) begin
        valid_d[k] <= valid_d[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      sb_d[1] <= mit_in_sb;
      for (int k = 2; k <= DETECT_STAGES; k++) begin
        sb_d[k] <= sb_d[k-1];
      end
    end
  end

  // ==========================================================================
  // Detectors
  // ==========================================================================

  hrs_cbuf_word_t   [N_LANES-1:0]              detect_word;
  logic             [N_LANES-1:0]              detect_open;
  logic             [N_LANES-1:0]              detect_open_parity;
  logic             [N_LANES-1:0][INDEX_W-1:0] detect_open_start;
  logic             [N_LANES-1:0]              detect_close;
  logic             [N_LANES-1:0]              detect_close_parity;
  logic             [N_LANES-1:0][INDEX_W-1:0] detect_close_start;
  logic             [N_LANES-1:0][INDEX_W-1:0] detect_close_end;
  logic             [N_LANES-1:0]              detect_close_interp;
  logic             [N_LANES-1:0][        1:0] detect_close_anchor;
  hrs_cond_sample_t [N_LANES-1:0]              detect_close_left;
  hrs_cond_sample_t [N_LANES-1:0]              detect_close_right;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_detect
    hrs_mit_detect #(
        .ENTRIES(ENTRIES)
    ) u_detect (
        .clk                 (clk),
        .rst_n               (rst_n),
        .be_en               (be_en),
        .det_in_valid        (mit_in_valid),
        .det_in_first        (mit_in_sb.first),
        .det_in_index        (index_in),
        .det_in_samples      (record_in.samples),
        .det_in_entry        (entry_in),
        .det_in_cfg          (record_in.mit),
        .det_in_word         (mit_in_data[lane]),
        .det_out_word        (detect_word[lane]),
        .det_out_open        (detect_open[lane]),
        .det_out_open_parity (detect_open_parity[lane]),
        .det_out_open_start  (detect_open_start[lane]),
        .det_out_close       (detect_close[lane]),
        .det_out_close_parity(detect_close_parity[lane]),
        .det_out_close_start (detect_close_start[lane]),
        .det_out_close_end   (detect_close_end[lane]),
        .det_out_close_interp(detect_close_interp[lane]),
        .det_out_close_anchor(detect_close_anchor[lane]),
        .det_out_close_left  (detect_close_left[lane]),
        .det_out_close_right (detect_close_right[lane])
    );
  end

  // ==========================================================================
  // Look-ahead delay line
  // ==========================================================================

  logic [DELAY_W-1:0] line_ptr;
  logic [ LINE_W-1:0] line_write;
  logic [ LINE_W-1:0] line_read;
  logic [  DELAY-1:0] line_valid;

  assign line_write = {sb_d[DETECT_STAGES], detect_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ptr   <= '0;
      line_valid <= '0;
    end else if (be_en) begin
      line_ptr   <= line_ptr + 1'b1;
      line_valid <= {line_valid[DELAY-2:0], valid_d[DETECT_STAGES]};
    end
  end

  // The oldest entry is read one cycle before it is overwritten, so a word
  // leaves exactly DELAY enabled cycles after it was written.
  hrs_ram_1r1w #(
      .DEPTH(DELAY),
      .WIDTH(LINE_W)
  ) u_line (
      .clk        (clk),
      .ram_wr_en  (be_en),
      .ram_wr_addr(line_ptr),
      .ram_wr_data(line_write),
      .ram_rd_en  (be_en),
      .ram_rd_addr(line_ptr + 1'b1),
      .ram_rd_data(line_read)
  );

  hrs_block_sb_t                sb_o1;
  hrs_cbuf_word_t [N_LANES-1:0] word_o1;
  logic                         valid_o1;

  assign valid_o1 = line_valid[DELAY-1];
  assign {sb_o1, word_o1} = line_read;

  // ==========================================================================
  // Repair
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, which asserts that no burst is lost
  logic [N_LANES-1:0] queue_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [N_LANES-1:0][7:0] repair_bursts;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_repair
    hrs_mit_repair u_repair (
        .clk                (clk),
        .rst_n              (rst_n),
        .be_en              (be_en),
        .rep_in_valid       (valid_o1),
        .rep_in_first       (valid_o1 && sb_o1.first),
        .rep_in_last        (valid_o1 && sb_o1.last),
        .rep_in_word        (word_o1[lane]),
        .det_in_open        (detect_open[lane]),
        .det_in_open_parity (detect_open_parity[lane]),
        .det_in_open_start  (detect_open_start[lane]),
        .det_in_close       (detect_close[lane]),
        .det_in_close_parity(detect_close_parity[lane]),
        .det_in_close_start (detect_close_start[lane]),
        .det_in_close_end   (detect_close_end[lane]),
        .det_in_close_interp(detect_close_interp[lane]),
        .det_in_close_anchor(detect_close_anchor[lane]),
        .det_in_close_left  (detect_close_left[lane]),
        .det_in_close_right (detect_close_right[lane]),
        .rep_out_full       (queue_full[lane]),
        .rep_out_word       (mit_out_data[lane]),
        .rep_out_bursts     (repair_bursts[lane])
    );
  end

  // ==========================================================================
  // Sideband through the repair stages
  // ==========================================================================

  logic          valid_o[2:REPAIR_STAGES+1];
  hrs_block_sb_t sb_o   [2:REPAIR_STAGES+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 2; k <= REPAIR_STAGES + 1; k++) begin
        valid_o[k] <= 1'b0;
      end
    end else if (be_en) begin
      valid_o[2] <= valid_o1;
      for (int k = 3; k <= REPAIR_STAGES + 1; k++) begin
        valid_o[k] <= valid_o[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      sb_o[2] <= sb_o1;
      for (int k = 3; k <= REPAIR_STAGES + 1; k++) begin
        sb_o[k] <= sb_o[k-1];
      end
    end
  end

  assign mit_out_valid = valid_o[REPAIR_STAGES+1];
  assign mit_out_sb = sb_o[REPAIR_STAGES+1];

  // ==========================================================================
  // Burst counts per slot and channel
  // ==========================================================================

  // Every channel group of a chirp leaves here before the DMA builds its
  // header, so each chirp overwrites all of its slot's counts.
  logic [N_SLOTS-1:0][MAX_CHANNELS-1:0][7:0] bursts_q;
  logic                                      block_end;

  assign block_end = be_en && mit_out_valid && mit_out_sb.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_q <= '0;
    end else if (block_end) begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        bursts_q[mit_out_sb.slot][int'(mit_out_sb.group)*N_LANES+lane] <= repair_bursts[lane];
      end
    end
  end

  assign mit_dma_bursts = bursts_q;

endmodule

// ----------------------------------------------------------------------------
// hrs_cell_read.sv : cell buffer read side, row header and output queue
// ----------------------------------------------------------------------------

module hrs_cell_read
  import hrs_frame_pkg::*;
  import hrs_cell_pkg::*;
#(
    parameter int N_CHANNELS = 16
) (
    input logic clk,
    input logic rst_n,
    input hrs_job_run_t [JOB_COPIES-1:0] job_run,
    input logic [CELL_HALVES-1:0] cell_read_complete,
    input hrs_cell_row_t [CELL_HALVES-1:0] cell_read_row,
    input logic [CELL_HALVES-1:0][W_DOUT-1:0] cell_read_peak,
    output logic [CELL_HALVES-1:0] read_cell_bank_en,
    output logic [$clog2(ROW_WORDS_PER_CHANNEL*N_CHANNELS/4)-1:0] read_cell_bank_addr,
    input logic [CELL_HALVES-1:0][FP_AXI_DATA_W/(2*W_CELL)-1:0][2*W_DOUT-1:0] cell_read_bank_rdata,
    output logic [CELL_HALVES-1:0] read_cell_power_en,
    output logic [POWER_ADDR_W-1:0] read_cell_power_addr,
    input logic [CELL_HALVES-1:0][FP_AXI_DATA_W-1:0] cell_read_power_rdata,
    output logic [CELL_HALVES-1:0] read_cell_release,
    output logic cell_write_valid,
    output logic [FP_AXI_DATA_W-1:0] cell_write_data,
    output hrs_write_tag_t cell_write_tag,
    input logic write_cell_ready
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int N_BANKS = FP_AXI_DATA_W / (2 * W_CELL);  // words per cell beat
  localparam int BEATS_PER_CELL = N_CHANNELS / N_BANKS;  // beats of C words
  localparam int PART_W = BEATS_PER_CELL > 1 ? $clog2(BEATS_PER_CELL) : 1;
  localparam int BANK_ADDR_W = $clog2(ROW_WORDS_PER_CHANNEL * BEATS_PER_CELL);
  localparam int BIN_INDEX_W = CELL_INDEX_W;
  localparam int LOG2W_W = $clog2(LOG2_NDMAX - LOG2B_MIN + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int TAG_W = $bits(hrs_write_tag_t);
  localparam int CODES = 1 << TX_W;  // transmitters 0 to 11, padded to a power of two

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_HEADER,
    READ_CELLS,
    READ_POWER
  } read_state_e;

  // ==========================================================================
  // Row start
  // ==========================================================================

  read_state_e                                read_state_q;
  logic                                       read_half_q;
  logic                                       read_start;
  logic                                       read_issue;
  logic                                       band_wait;
  logic                                       read_cell_last;
  logic                                       read_power_last;
  logic          [ BANK_ADDR_W-1:0]           read_index_q;
  logic          [ BANK_ADDR_W-1:0]           read_last_cell_q;
  logic          [POWER_ADDR_W-1:0]           read_last_power_q;
  logic                                       read_ddma_q;
  logic          [ BAND_CELL_W-1:0]           read_ddma_last_q;
  logic          [     LOG2W_W-1:0]           read_log2w_q;
  logic          [      BAND_W-1:0]           read_band_mask_q;
  logic          [        TX_W-1:0]           read_tx_last_q;
  logic          [       CODES-1:0][TX_W-1:0] read_code_q;
  logic          [ OUT_COUNT_W-1:0]           out_pending_q;
  logic                                       out_pop;
  hrs_cell_row_t                              read_row;
  // verilator lint_off UNUSEDSIGNAL
  // Only the header and mode fields of the job are read
  hrs_job_run_t                               read_job;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       start_ddma;
  logic          [   ND_LOG2_W-1:0]           start_log2_cells;
  logic          [SLOT_COUNT_W-1:0]           start_slots;
  logic          [ BANK_ADDR_W-1:0]           start_cell_beats;
  logic          [       CODES-1:0][TX_W-1:0] start_code;

  assign read_row = cell_read_row[read_half_q];
  assign read_job = job_run[read_row.copy];
  assign read_start = read_state_q == READ_IDLE && cell_read_complete[read_half_q];
  assign read_issue = read_state_q != READ_IDLE && out_pending_q != OUT_COUNT_W'(OUT_DEPTH) &&
      !band_wait;

  // A row holds N_c cells of V / 4 beats: N_D cells of C or T C words, or
  // W = N_D / B cells of T C words in DDMA
  assign start_ddma = read_job.mode == MODE_DDMA;
  assign start_log2_cells = start_ddma ? read_row.log2n - ND_LOG2_W'(read_job.log2b) : read_row.log2n;
  assign start_slots = read_job.mode == MODE_PLAIN ? SLOT_COUNT_W'(1) : read_job.slots;
  assign start_cell_beats = BANK_ADDR_W'(start_slots) * BANK_ADDR_W'(BEATS_PER_CELL);

  // Code of each transmitter, the inverse of the slot table
  always_comb begin
    start_code = '0;
    for (int x = 0; x < CODES; x++) begin
      for (int t = 0; t < MAX_SLOTS; t++) begin
        if (SLOT_COUNT_W'(t) < read_job.slots && read_job.slot_tx[t] == TX_W'(x)) begin
          start_code[x] = start_code[x] | TX_W'(t);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_ddma_q <= start_ddma;
      read_ddma_last_q <= BAND_CELL_W'((1 << (read_row.log2n - ND_LOG2_W'(read_job.log2b))) - 1);
      read_last_cell_q <= BANK_ADDR_W'((start_cell_beats << start_log2_cells) - 1'b1);
      read_last_power_q <= start_log2_cells >= ND_LOG2_W'(POWER_SLOT_W) ?
          POWER_ADDR_W'((1 << (start_log2_cells - ND_LOG2_W'(POWER_SLOT_W))) - 1) : '0;
      read_log2w_q <= LOG2W_W'(read_row.log2n - ND_LOG2_W'(read_job.log2b));
      read_band_mask_q <= BAND_W'((1 << read_job.log2b) - 1);
      read_tx_last_q <= start_ddma ? TX_W'(read_job.slots - 1'b1) : '0;
      read_code_q <= start_code;
    end
  end

  // ==========================================================================
  // Read order
  // ==========================================================================

  // Plain and TDM rows are read in address order. A DDMA cell d takes
  // transmitter x from bin d + ((BAND_d + t) mod B) W, t the code of x, each
  // as C / 4 beats of its bin.
  logic [     PART_W-1:0] part_q;
  logic [       TX_W-1:0] tx_q;
  logic [BAND_CELL_W-1:0] cell_q;
  logic                   part_last;
  logic                   tx_last;
  logic                   cell_issue;
  logic                   group_end;
  logic [     BAND_W-1:0] cell_band;
  logic [     BAND_W-1:0] code_band;
  logic [BIN_INDEX_W-1:0] code_bin;
  logic [BANK_ADDR_W-1:0] ddma_addr;

  assign part_last = part_q == PART_W'(BEATS_PER_CELL - 1);
  assign tx_last = tx_q == read_tx_last_q;
  assign cell_issue = read_issue && read_state_q == READ_CELLS;
  assign group_end  = cell_issue && part_last && tx_last &&
      (&cell_q[POWER_SLOT_W-1:0] || cell_q == read_ddma_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q <= '0;
      tx_q   <= '0;
      cell_q <= '0;
    end else if (cell_issue) begin
      part_q <= part_last ? '0 : part_q + 1'b1;
      if (part_last) begin
        tx_q <= tx_last || read_cell_last ? '0 : tx_q + 1'b1;
      end
      if (part_last && tx_last) begin
        cell_q <= read_cell_last ? '0 : cell_q + 1'b1;
      end
    end
  end

  // BAND of each cell comes from bits 3:0 of its power word, which the band
  // choice has written before the row is complete. The power beat of a
  // group of eight cells is fetched into one of two group buffers before
  // the group is read: groups 0 and 1 at the row's start, group j + 2 when
  // group j ends. A fetch returns two clocks after it is issued, so the
  // first cell of a row waits one clock and later groups never wait.
  localparam int GROUP_W = BAND_CELL_W - POWER_SLOT_W;

  logic [        1:0]                                 fetch_q;
  logic [        1:0]                                 fetch_slot_q;
  logic                                               fetch_start_q;
  logic                                               fetch_issue;
  logic [GROUP_W-1:0]                                 fetch_group;
  logic [GROUP_W-1:0]                                 group_q;
  logic [        1:0]                                 band_ready_q;
  logic [        1:0][POWER_PER_BEAT-1:0][BAND_W-1:0] band_group_q;

  // Fetch in the start clock, in the clock after it and at every group's
  // end while a group two ahead exists
  assign fetch_group = read_start ? '0 : fetch_start_q ? GROUP_W'(1) : group_q + GROUP_W'(2);
  assign fetch_issue = (read_start && start_ddma) ||
      (fetch_start_q && read_ddma_last_q > BAND_CELL_W'(POWER_PER_BEAT - 1)) ||
      (group_end && read_ddma_q &&
       {group_q + GROUP_W'(2), POWER_SLOT_W'(0)} <= read_ddma_last_q &&
       group_q + GROUP_W'(2) != '0);
  assign band_wait = read_ddma_q && read_state_q == READ_CELLS && !band_ready_q[group_q[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q       <= '0;
      fetch_start_q <= 1'b0;
      band_ready_q  <= '0;
      group_q       <= '0;
    end else begin
      fetch_q       <= {fetch_q[0], fetch_issue};
      fetch_start_q <= read_start && start_ddma;
      if (read_start) begin
        group_q <= '0;
      end else if (group_end) begin
        group_q <= group_q + 1'b1;
      end
      for (int i = 0; i < 2; i++) begin
        if (fetch_q[1] && fetch_slot_q[1] == 1'(i)) begin
          band_ready_q[i] <= 1'b1;
        end else if ((group_end && group_q[0] == 1'(i)) || read_start) begin
          band_ready_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    fetch_slot_q <= {fetch_slot_q[0], fetch_group[0]};
    if (fetch_q[1]) begin
      for (int i = 0; i < POWER_PER_BEAT; i++) begin
        band_group_q[fetch_slot_q[1]][i] <=
            cell_read_power_rdata[read_half_q][POWER_WORD_W*i+:BAND_W];
      end
    end
  end

  assign cell_band = band_group_q[group_q[0]][cell_q[POWER_SLOT_W-1:0]];
  assign code_band = (cell_band + BAND_W'(read_code_q[tx_q])) & read_band_mask_q;
  assign code_bin = BIN_INDEX_W'((BIN_INDEX_W'(code_band) << read_log2w_q) | BIN_INDEX_W'(cell_q));
  assign ddma_addr = BANK_ADDR_W'((BANK_ADDR_W'(code_bin) << $clog2(
      BEATS_PER_CELL
  )) | BANK_ADDR_W'(part_q));

  assign read_cell_last = read_index_q == read_last_cell_q;
  assign read_power_last = POWER_ADDR_W'(read_index_q) == read_last_power_q;

  for (genvar h = 0; h < CELL_HALVES; h++) begin : g_read_en
    assign read_cell_bank_en[h] = read_issue && read_state_q == READ_CELLS && read_half_q == 1'(h);
    assign read_cell_power_en[h] = (fetch_issue || (read_issue && read_state_q == READ_POWER)) &&
        read_half_q == 1'(h);
    assign read_cell_release[h] = read_issue && read_state_q == READ_POWER && read_power_last &&
        read_half_q == 1'(h);
  end

  assign read_cell_bank_addr = read_ddma_q ? ddma_addr : read_index_q;
  assign read_cell_power_addr = fetch_issue ? POWER_ADDR_W'(fetch_group) :
      POWER_ADDR_W'(read_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= READ_IDLE;
      read_half_q  <= 1'b0;
      read_index_q <= '0;
    end else begin
      case (read_state_q)
        READ_IDLE: begin
          if (read_start) begin
            read_state_q <= READ_HEADER;
            read_index_q <= '0;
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
            read_index_q <= read_cell_last ? '0 : read_index_q + 1'b1;
          end
        end
        default: begin
          if (read_issue) begin
            read_state_q <= read_power_last ? READ_IDLE : READ_POWER;
            read_index_q <= read_power_last ? '0 : read_index_q + 1'b1;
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
      out_pending_q <= read_issue ? out_pending_q + 1'b1 : out_pending_q - 1'b1;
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
  assign row_exponent = cell_read_peak[read_half_q] != '0 ? read_row.exponent : '0;
  assign row_bin = read_job.bin_first + read_job.bin_offset + BIN_W'(read_row.row);
  assign header_beat = {
    32'd0,
    30'd0,
    read_job.all_missing,
    read_row.read_error,
    16'd0,
    read_job.missing,
    32'(cell_read_peak[read_half_q]),
    9'd0,
    read_job.log2b,
    read_job.slots,
    2'd0,
    read_job.mode,
    read_job.log2nd,
    row_exponent,
    21'd0,
    row_bin,
    16'(read_row.row),
    read_job.id,
    read_job.frame
  };

  always_comb begin
    read_tag = '0;
    read_tag.copy = read_row.copy;
    read_tag.row = read_row.row;
    read_tag.kind        = read_state_q == READ_HEADER ? WRITE_HEADER :
                           read_state_q == READ_CELLS ? WRITE_CELLS : WRITE_POWER;
    read_tag.region_last = read_state_q == READ_CELLS ? read_cell_last :
                           read_state_q == READ_POWER && read_power_last;
    read_tag.job_last = read_state_q == READ_POWER && read_power_last && read_row.job_last;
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
      cell_beat[2*W_CELL*b+:W_CELL] =
          W_CELL'(signed'(cell_read_bank_rdata[r2_half_q][b][W_DOUT-1:0]));
      cell_beat[2*W_CELL*b+W_CELL+:W_CELL] =
          W_CELL'(signed'(cell_read_bank_rdata[r2_half_q][b][2*W_DOUT-1:W_DOUT]));
    end
  end

  always_comb begin
    case (r2_tag_q.kind)
      WRITE_HEADER: out_beat = r2_header_q;
      WRITE_CELLS:  out_beat = cell_beat;
      default:      out_beat = cell_read_power_rdata[r2_half_q];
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

  assign out_pop = cell_write_valid && write_cell_ready;

  hrs_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(FP_AXI_DATA_W + TAG_W)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (r2_valid_q),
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
  if (N_CHANNELS % N_BANKS != 0 || (BEATS_PER_CELL & (BEATS_PER_CELL - 1)) != 0) begin : g_bad_build
    $error("hrs_cell_read: N_CHANNELS / 4 must be a power of two");
  end

endmodule

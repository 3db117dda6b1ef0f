// ----------------------------------------------------------------------------
// hrs_chirp_buffer_formal.sv : bank ownership, read order and slot proofs
// ----------------------------------------------------------------------------

module hrs_chirp_buffer_formal
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 4,
    parameter int N_STREAMS = 1,
    parameter int N_LANES = 1,
    parameter int LOG2_NMAX = 8
) (
    input logic                                           clk,
    input logic                                           want_open,
    input logic                                           want_close,
    input logic             [N_STREAMS-1:0]               want_beat,
    input logic             [N_STREAMS-1:0]               want_store,
    input logic             [N_STREAMS-1:0][ INDEX_W-1:0] beat_index,
    input hrs_cond_sample_t [N_STREAMS-1:0][REF_LANE-1:0] beat_data,
    input logic             [N_STREAMS-1:0][REF_LANE-1:0] beat_clip,
    input hrs_chirp_rec_t                                 open_rec,
    input hrs_coef_t                                      open_coef,
    input hrs_chirp_flags_t                               close_flags,
    input logic                                           be_en,
    input logic                                           be_cbuf_drained,
    input logic                                           want_release,
    input logic             [   SLOT_W-1:0]               release_slot
);

  logic                             rst_n;
  logic             [N_STREAMS-1:0] cond_cbuf_valid;
  hrs_beat_tag_t    [N_STREAMS-1:0] cond_cbuf_tag;
  logic                             timing_cbuf_open;
  logic                             timing_cbuf_open_bank;
  hrs_chirp_rec_t                   timing_cbuf_open_rec;
  logic                             timing_cbuf_close;
  logic                             timing_cbuf_close_bank;
  logic                             cbuf_timing_free;
  logic                             cbuf_timing_free_bank;
  logic                             cbuf_be_valid;
  hrs_cond_sample_t [  N_LANES-1:0] cbuf_be_data;
  logic             [  N_LANES-1:0] cbuf_be_clip;
  hrs_block_sb_t                    cbuf_be_sb;
  hrs_slot_t        [  N_SLOTS-1:0] cbuf_be_slots;
  logic             [  N_SLOTS-1:0] cbuf_be_slot_valid;
  logic                             dma_cbuf_release;
  logic             [          1:0] cbuf_regs_banks_busy;
  logic             [          1:0] cbuf_regs_window_busy;
  logic             [          1:0] cbuf_regs_basis_busy;
  logic                             cbuf_regs_be_busy;

  hrs_chirp_buffer #(
      .N_CHANNELS(N_CHANNELS),
      .N_STREAMS (N_STREAMS),
      .N_LANES   (N_LANES),
      .LOG2_NMAX (LOG2_NMAX)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cond_cbuf_valid        (cond_cbuf_valid),
      .cond_cbuf_data         (beat_data),
      .cond_cbuf_clip         (beat_clip),
      .cond_cbuf_tag          (cond_cbuf_tag),
      .timing_cbuf_open       (timing_cbuf_open),
      .timing_cbuf_open_bank  (timing_cbuf_open_bank),
      .timing_cbuf_open_rec   (timing_cbuf_open_rec),
      .timing_cbuf_open_coef  (open_coef),
      .timing_cbuf_close      (timing_cbuf_close),
      .timing_cbuf_close_bank (timing_cbuf_close_bank),
      .timing_cbuf_close_flags(close_flags),
      .cbuf_timing_free       (cbuf_timing_free),
      .cbuf_timing_free_bank  (cbuf_timing_free_bank),
      .est_cbuf_fit_valid     (1'b0),
      .est_cbuf_fit_bank      (1'b0),
      .est_cbuf_fit           ('0),
      .est_cbuf_coef          ('0),
      .be_en                  (be_en),
      .be_cbuf_drained        (be_cbuf_drained),
      .cbuf_be_valid          (cbuf_be_valid),
      .cbuf_be_data           (cbuf_be_data),
      .cbuf_be_clip           (cbuf_be_clip),
      .cbuf_be_sb             (cbuf_be_sb),
      .cbuf_be_slots          (cbuf_be_slots),
      .cbuf_be_slot_valid     (cbuf_be_slot_valid),
      .dma_cbuf_release       (dma_cbuf_release),
      .dma_cbuf_release_slot  (release_slot),
      .cbuf_regs_banks_busy   (cbuf_regs_banks_busy),
      .cbuf_regs_window_busy  (cbuf_regs_window_busy),
      .cbuf_regs_basis_busy   (cbuf_regs_basis_busy),
      .cbuf_regs_be_busy      (cbuf_regs_be_busy)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Chirp timing
  // ==========================================================================

  // A request closes the open chirp and opens the next one, which is
  // dropped when no bank is free at the request. The open reaches the
  // buffer one cycle later, from flops, as in chirp timing.
  logic chirp_open_q;
  logic chirp_bank_q;
  logic chirp_dropped_q;
  logic open_pending_q;
  logic close_now;
  logic chirp_next;
  logic tag_bank;
  logic tag_dropped;

  assign close_now   = chirp_open_q && (want_close || want_open);
  assign chirp_next  = want_open || (chirp_open_q && !close_now);
  assign tag_bank    = want_open ? cbuf_timing_free_bank : chirp_bank_q;
  assign tag_dropped = want_open ? !cbuf_timing_free : chirp_dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_open_q           <= 1'b0;
      chirp_bank_q           <= 1'b0;
      chirp_dropped_q        <= 1'b0;
      open_pending_q         <= 1'b0;
      timing_cbuf_close      <= 1'b0;
      timing_cbuf_close_bank <= 1'b0;
    end else begin
      chirp_open_q      <= chirp_next;
      open_pending_q    <= want_open;
      timing_cbuf_close <= close_now && !chirp_dropped_q;
      if (want_open) begin
        chirp_bank_q    <= cbuf_timing_free_bank;
        chirp_dropped_q <= !cbuf_timing_free;
      end
      if (close_now) begin
        timing_cbuf_close_bank <= chirp_bank_q;
      end
    end
  end

  assign timing_cbuf_open      = open_pending_q && !chirp_dropped_q;
  assign timing_cbuf_open_bank = chirp_bank_q;

  // Every chirp of this build is one size
  always_comb begin
    timing_cbuf_open_rec       = open_rec;
    timing_cbuf_open_rec.log2n = LOG2N_W'(LOG2_NMAX);
  end

  // ==========================================================================
  // Conditioner delay of the beat tags
  // ==========================================================================

  logic          [COND_LATENCY-1:0][N_STREAMS-1:0] tag_valid_q;
  hrs_beat_tag_t [COND_LATENCY-1:0][N_STREAMS-1:0] tag_q;
  hrs_beat_tag_t [   N_STREAMS-1:0]                tag_now;

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      tag_now[stream] = '0;
      tag_now[stream].store = want_beat[stream] && chirp_next && !tag_dropped && want_store[stream];
      tag_now[stream].bank = tag_bank;
      tag_now[stream].index = beat_index[stream];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      tag_q       <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[COND_LATENCY-2:0], want_beat};
      tag_q       <= {tag_q[COND_LATENCY-2:0], tag_now};
    end
  end

  assign cond_cbuf_valid = tag_valid_q[COND_LATENCY-1];
  assign cond_cbuf_tag   = tag_q[COND_LATENCY-1];

  // ==========================================================================
  // Slot release
  // ==========================================================================

  // A slot is released only after the last block of its chirp has left
  logic [N_SLOTS-1:0] slot_done_q;
  logic               chirp_leaves;

  assign chirp_leaves = be_en && cbuf_be_valid && cbuf_be_sb.last && cbuf_be_sb.chirp_last;
  assign dma_cbuf_release = want_release && slot_done_q[release_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done_q <= '0;
    end else begin
      for (int slot = 0; slot < N_SLOTS; slot++) begin
        if (chirp_leaves && cbuf_be_sb.slot == SLOT_W'(slot)) begin
          slot_done_q[slot] <= 1'b1;
        end else if (dma_cbuf_release && release_slot == SLOT_W'(slot)) begin
          slot_done_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Close order, as the closes reach the bank state
  // ==========================================================================

  logic [1:0] closed_bank_q;
  logic [1:0] closed_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_bank_q  <= '0;
      closed_count_q <= '0;
    end else begin
      case ({
        dut.close_arrive, dut.read_start
      })
        2'b10: begin
          closed_bank_q[closed_count_q[0]] <= dut.close_arrive_bank;
          closed_count_q <= closed_count_q + 2'd1;
        end
        2'b01: begin
          closed_bank_q[0] <= closed_bank_q[1];
          closed_count_q   <= closed_count_q - 2'd1;
        end
        2'b11: begin
          if (closed_count_q == 2'd1) begin
            closed_bank_q[0] <= dut.close_arrive_bank;
          end else begin
            closed_bank_q[0] <= closed_bank_q[1];
            closed_bank_q[1] <= dut.close_arrive_bank;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Chirp seen at the read side
  // ==========================================================================

  logic              in_chirp_q;
  logic [SLOT_W-1:0] chirp_slot_q;
  logic              chirp_start;

  assign chirp_start = be_en && cbuf_be_valid && cbuf_be_sb.first && cbuf_be_sb.group == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_chirp_q   <= 1'b0;
      chirp_slot_q <= '0;
    end else if (chirp_start) begin
      in_chirp_q   <= !(cbuf_be_sb.last && cbuf_be_sb.chirp_last);
      chirp_slot_q <= cbuf_be_sb.slot;
    end else if (chirp_leaves) begin
      in_chirp_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] OPEN = 2'd1;
  localparam logic [1:0] CLOSED = 2'd2;
  localparam logic [1:0] READING = 2'd3;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    cbuf_write_open_a :
    assert property (@(posedge clk) !rst_n || !(|dut.write_en[bank])
                     || dut.bank_state_q[bank] == OPEN);

    cbuf_read_closed_a :
    assert property (@(posedge clk) !rst_n || !(|dut.ram_read[bank])
                     || dut.bank_state_q[bank] == READING);

    cbuf_open_free_a :
    assert property (@(posedge clk) !rst_n
                     || !(timing_cbuf_open && timing_cbuf_open_bank == bank[0])
                     || dut.bank_state_q[bank] == FREE);

    cbuf_close_open_a :
    assert property (@(posedge clk) !rst_n
                     || !(dut.close_arrive && dut.close_arrive_bank == bank[0])
                     || dut.bank_state_q[bank] == OPEN);
  end

  cbuf_read_order_a :
  assert property (@(posedge clk) !rst_n || !dut.read_start
                   || (closed_count_q != '0 && dut.read_head == closed_bank_q[0]));

  cbuf_slot_take_free_a :
  assert property (@(posedge clk) !rst_n || !dut.read_start || !cbuf_be_slot_valid[dut.free_slot]);

  cbuf_block_slot_valid_a :
  assert property (@(posedge clk) !rst_n || !cbuf_be_valid || cbuf_be_slot_valid[cbuf_be_sb.slot]);

  cbuf_chirp_one_slot_a :
  assert property (@(posedge clk) !rst_n || !(cbuf_be_valid && in_chirp_q)
                   || cbuf_be_sb.slot == chirp_slot_q);

  // A slot being read is valid, and it is not yet marked as left
  cbuf_read_slot_valid_a :
  assert property (@(posedge clk) !rst_n || !dut.reading_q
                   || (cbuf_be_slot_valid[dut.read_slot_q] && !slot_done_q[dut.read_slot_q]));

  cbuf_block_slot_open_a :
  assert property (@(posedge clk) !rst_n || !cbuf_be_valid || !slot_done_q[cbuf_be_sb.slot]);

  cbuf_done_slot_valid_a :
  assert property (@(posedge clk) !rst_n || (slot_done_q & ~cbuf_be_slot_valid) == '0);

endmodule

// ----------------------------------------------------------------------------
// hrs_chirp_buffer_checker.sv : bank, slot and read-order assertions
// ----------------------------------------------------------------------------

module hrs_chirp_buffer_checker
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_STREAMS = 4,
    parameter int N_LANES = 2
) (
    input logic                                                           clk,
    input logic                                                           rst_n,
    input logic             [          1:0][           1:0]               bank_state_q,
    input logic             [          1:0][N_CHANNELS-1:0]               write_en,
    input logic             [          1:0][N_CHANNELS-1:0]               ram_read,
    input logic             [N_STREAMS-1:0]                               write_stream,
    input hrs_beat_tag_t    [N_STREAMS-1:0]                               cond_cbuf_tag,
    input logic             [          1:0][ N_STREAMS-1:0][SAMPLE_W-1:0] bank_received_q,
    input logic                                                           timing_cbuf_open,
    input logic                                                           timing_cbuf_open_bank,
    input logic                                                           close_arrive,
    input logic                                                           close_arrive_bank,
    input logic                                                           read_start,
    input logic                                                           read_head,
    input logic             [          1:0]                               order_count_q,
    input logic             [  N_SLOTS-1:0]                               slot_valid_q,
    input hrs_slot_t        [  N_SLOTS-1:0]                               slot_q,
    input logic             [   SLOT_W-1:0]                               free_slot,
    input logic                                                           reading_q,
    input logic             [   SLOT_W-1:0]                               read_slot_q,
    input logic                                                           dma_cbuf_release,
    input logic             [   SLOT_W-1:0]                               dma_cbuf_release_slot,
    input logic                                                           be_en,
    input logic                                                           cbuf_be_valid,
    input hrs_cond_sample_t [  N_LANES-1:0]                               cbuf_be_data,
    input logic             [  N_LANES-1:0]                               cbuf_be_clip,
    input hrs_block_sb_t                                                  cbuf_be_sb
);

  // Bank states, as encoded in the buffer
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] OPEN = 2'd1;
  localparam logic [1:0] CLOSED = 2'd2;
  localparam logic [1:0] READING = 2'd3;

  logic last_closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_closed_q <= 1'b0;
    end else if (close_arrive) begin
      last_closed_q <= close_arrive_bank;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    // Ownership
    write_open_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        |write_en[bank] |-> bank_state_q[bank] == OPEN)
    else $error("%m: bank %0d written while not open", bank);

    read_closed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        |ram_read[bank] |-> bank_state_q[bank] == READING)
    else $error("%m: bank %0d read while not being read out", bank);

    open_free_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_cbuf_open && timing_cbuf_open_bank == bank[0] |-> bank_state_q[bank] == FREE)
    else $error("%m: bank %0d opened while in use", bank);

    close_open_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        close_arrive && close_arrive_bank == bank[0] |-> bank_state_q[bank] == OPEN)
    else $error("%m: bank %0d closed while not open", bank);

    // Samples arrive in order, so no index is written twice
    for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
      write_once_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_stream[stream] && cond_cbuf_tag[stream].bank == bank[0]
          |-> SAMPLE_W'(cond_cbuf_tag[stream].index) == bank_received_q[bank][stream])
      else
        $error(
            "%m: bank %0d stream %0d sample %0d out of order",
            bank,
            stream,
            cond_cbuf_tag[stream].index
        );
    end
  end

  // Read order
  read_oldest_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_start && order_count_q == 2'd2 |-> read_head != last_closed_q)
  else $error("%m: newer chirp read first");

  read_closed_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_start |-> bank_state_q[read_head] == CLOSED)
  else $error("%m: read started on a bank that is not closed");

  // Slots
  release_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cbuf_release |-> slot_valid_q[dma_cbuf_release_slot])
  else $error("%m: slot %0d released while free", dma_cbuf_release_slot);

  slot_take_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !slot_valid_q[free_slot])
  else $error("%m: read started into slot %0d, which is in use", free_slot);

  read_slot_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) reading_q |-> slot_valid_q[read_slot_q])
  else $error("%m: chirp read into slot %0d, which is free", read_slot_q);

  block_slot_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_be_valid |-> slot_valid_q[cbuf_be_sb.slot])
  else $error("%m: block names slot %0d, which is free", cbuf_be_sb.slot);

  // A held slot keeps its coefficients and fit, so every block of its chirp
  // applies one fit
  for (genvar slot = 0; slot < N_SLOTS; slot++) begin : g_slot
    slot_fit_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q[slot] && $past(
        slot_valid_q[slot]
    ) |-> $stable(
        slot_q[slot].coef
    ) && $stable(
        slot_q[slot].fit
    ))
    else $error("%m: slot %0d changed its coefficients or fit while held", slot);
  end

  block_fit_id_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_be_valid |-> cbuf_be_sb.fit_id == slot_q[cbuf_be_sb.slot].fit.fit_id)
  else
    $error(
        "%m: block of slot %0d carries fit %0d, the slot holds fit %0d",
        cbuf_be_sb.slot,
        cbuf_be_sb.fit_id,
        slot_q[cbuf_be_sb.slot].fit.fit_id
    );

  // Slot of the chirp leaving the read side
  logic              out_chirp_q;
  logic [SLOT_W-1:0] out_chirp_slot_q;
  logic              out_chirp_start;
  logic              out_chirp_end;

  assign out_chirp_start = be_en && cbuf_be_valid && cbuf_be_sb.first && cbuf_be_sb.group == '0;
  assign out_chirp_end   = be_en && cbuf_be_valid && cbuf_be_sb.last && cbuf_be_sb.chirp_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_chirp_q      <= 1'b0;
      out_chirp_slot_q <= '0;
    end else if (out_chirp_start) begin
      out_chirp_q      <= !out_chirp_end;
      out_chirp_slot_q <= cbuf_be_sb.slot;
    end else if (out_chirp_end) begin
      out_chirp_q <= 1'b0;
    end
  end

  chirp_one_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_be_valid && out_chirp_q |-> cbuf_be_sb.slot == out_chirp_slot_q)
  else $error("%m: slot changed from %0d to %0d inside a chirp", out_chirp_slot_q, cbuf_be_sb.slot);

  // Back-end protocol
  stall_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) !be_en |=> $stable(
      cbuf_be_valid
  ) && $stable(
      cbuf_be_sb
  ) && (!cbuf_be_valid || ($stable(
      cbuf_be_data
  ) && $stable(
      cbuf_be_clip
  ))))
  else $error("%m: read side moved without the enable");

  block_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && cbuf_be_valid && !cbuf_be_sb.last |=> cbuf_be_valid)
  else $error("%m: gap inside a block");

endmodule

bind hrs_chirp_buffer hrs_chirp_buffer_checker #(
    .N_CHANNELS(N_CHANNELS),
    .N_STREAMS (N_STREAMS),
    .N_LANES   (N_LANES)
) u_cbuf_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .bank_state_q         (bank_state_q),
    .write_en             (write_en),
    .ram_read             (ram_read),
    .write_stream         (write_stream),
    .cond_cbuf_tag        (cond_cbuf_tag),
    .bank_received_q      (bank_received_q),
    .timing_cbuf_open     (timing_cbuf_open),
    .timing_cbuf_open_bank(timing_cbuf_open_bank),
    .close_arrive         (close_arrive),
    .close_arrive_bank    (close_arrive_bank),
    .read_start           (read_start),
    .read_head            (read_head),
    .order_count_q        (order_count_q),
    .slot_valid_q         (slot_valid_q),
    .slot_q               (slot_q),
    .free_slot            (free_slot),
    .reading_q            (reading_q),
    .read_slot_q          (read_slot_q),
    .dma_cbuf_release     (dma_cbuf_release),
    .dma_cbuf_release_slot(dma_cbuf_release_slot),
    .be_en                (be_en),
    .cbuf_be_valid        (cbuf_be_valid),
    .cbuf_be_data         (cbuf_be_data),
    .cbuf_be_clip         (cbuf_be_clip),
    .cbuf_be_sb           (cbuf_be_sb)
);

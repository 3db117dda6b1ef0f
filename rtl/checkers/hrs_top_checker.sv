// ----------------------------------------------------------------------------
// hrs_top_checker.sv : fit identity, slot read and reference alignment assertions
// ----------------------------------------------------------------------------

module hrs_top_checker
  import hrs_pkg::*;
#(
    parameter int READERS = 7
) (
    input logic                clk,
    input logic                rst_n,
    input logic                be_en,
    // Slot table and the beats that read it
    input logic [ N_SLOTS-1:0]                slot_valid,
    input logic [ N_SLOTS-1:0][FIT_ID_W-1:0] slot_fit_id,
    input logic [READERS-1:0]                read_valid,
    input logic [READERS-1:0][  SLOT_W-1:0] read_slot,
    input logic [READERS-1:0][FIT_ID_W-1:0] read_fit_id,
    // Blocks entering the DMA
    input logic                bs_dma_valid,
    input logic                bs_dma_first,
    input logic [  SLOT_W-1:0] bs_dma_slot,
    input logic [FIT_ID_W-1:0] bs_dma_fit_id,
    // First header beat leaving on W
    input logic                header_accept,
    input logic [  SLOT_W-1:0] header_slot,
    input logic [FIT_ID_W-1:0] header_fit_id,
    // Reference lane at the extractor
    input logic                ref_open,
    input logic                ref_close,
    input logic                ref_sample,
    input logic [ INDEX_W-1:0] ref_index
);

  // ==========================================================================
  // Header fit identity
  // ==========================================================================

  // The block checkers hold every block of a chirp to one fit identity, and
  // the header must report that identity. A slot is not reused before its
  // header has left, so its entry holds until then.
  logic [N_SLOTS-1:0][FIT_ID_W-1:0] chirp_fit_id_q;
  logic [N_SLOTS-1:0]               chirp_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_fit_id_q <= '0;
      chirp_seen_q   <= '0;
    end else begin
      if (be_en && bs_dma_valid && bs_dma_first) begin
        chirp_fit_id_q[bs_dma_slot] <= bs_dma_fit_id;
        chirp_seen_q[bs_dma_slot]   <= 1'b1;
      end
      if (header_accept) begin
        chirp_seen_q[header_slot] <= 1'b0;
      end
    end
  end

  header_after_blocks_a :
  assert property (@(posedge clk) disable iff (!rst_n) header_accept |-> chirp_seen_q[header_slot])
  else $error("%m: header of slot %0d without blocks", header_slot);

  header_fit_id_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_accept |-> header_fit_id == chirp_fit_id_q[header_slot])
  else
    $error(
        "%m: header of slot %0d reports fit %0d, its blocks carried fit %0d",
        header_slot,
        header_fit_id,
        chirp_fit_id_q[header_slot]
    );

  // ==========================================================================
  // Slot reads
  // ==========================================================================

  // Every beat on which a unit reads the slot table must find its own chirp
  // there: the slot held and of the beat's fit. Bin selection reads on first
  // beats only, because the discarded tail of a chirp's last block can pass
  // it after the slot has been freed and loaded again.
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    slot_read_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        be_en && read_valid[r] |-> slot_valid[read_slot[r]]
        && slot_fit_id[read_slot[r]] == read_fit_id[r])
    else
      $error(
          "%m: reader %0d reads slot %0d for fit %0d, the slot is %s with fit %0d",
          r,
          read_slot[r],
          read_fit_id[r],
          slot_valid[read_slot[r]] ? "held" : "free",
          slot_fit_id[read_slot[r]]
      );
  end

  // ==========================================================================
  // Reference alignment
  // ==========================================================================

  // A close applies before an open of the same cycle, so a sample there
  // belongs to the new chirp. The reference samples of every chirp must then
  // arrive as 0, 1, 2 and so on, between the chirp's own open and close.
  logic             ref_chirp_q;
  logic [INDEX_W:0] ref_next_q;
  logic             ref_chirp_now;
  logic [INDEX_W:0] ref_want;

  assign ref_chirp_now = ref_open || (ref_chirp_q && !ref_close);
  assign ref_want      = ref_open ? '0 : ref_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_chirp_q <= 1'b0;
      ref_next_q  <= '0;
    end else begin
      ref_chirp_q <= ref_chirp_now;
      if (ref_sample) begin
        ref_next_q <= ref_want + 1'b1;
      end else if (ref_open) begin
        ref_next_q <= '0;
      end
    end
  end

  ref_in_chirp_a :
  assert property (@(posedge clk) disable iff (!rst_n) ref_sample |-> ref_chirp_now)
  else $error("%m: reference sample %0d outside a chirp", ref_index);

  ref_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_sample |-> (INDEX_W + 1)'(ref_index) == ref_want)
  else $error("%m: reference sample %0d where sample %0d was due", ref_index, ref_want);

endmodule

// Readers: mitigation, step 1, deskew, step 3, window, bin selection, DMA
bind hrs_top hrs_top_checker top_checker (
    .clk(clk),
    .rst_n(core_rst_n),
    .be_en(be_en),
    .slot_valid(cbuf_be_slot_valid),
    .slot_fit_id(slot_fit_id),
    .read_valid({
      bs_dma_valid,
      fftc_bs_valid && fftc_bs_sb.first,
      comp3_win_valid,
      fftb_comp3_valid,
      ffta_dsk_valid,
      mit_comp1_valid,
      cbuf_be_valid
    }),
    .read_slot({
      bs_dma_sb.slot,
      fftc_bs_sb.slot,
      comp3_win_sb.slot,
      fftb_comp3_sb.slot,
      ffta_dsk_sb.slot,
      mit_comp1_sb.slot,
      cbuf_be_sb.slot
    }),
    .read_fit_id({
      bs_dma_sb.fit_id,
      fftc_bs_sb.fit_id,
      comp3_win_sb.fit_id,
      fftb_comp3_sb.fit_id,
      ffta_dsk_sb.fit_id,
      mit_comp1_sb.fit_id,
      cbuf_be_sb.fit_id
    }),
    .bs_dma_valid(bs_dma_valid),
    .bs_dma_first(bs_dma_sb.first),
    .bs_dma_slot(bs_dma_sb.slot),
    .bs_dma_fit_id(bs_dma_sb.fit_id),
    .header_accept(u_dma.burst.w_accept && u_dma.burst.job_head.header && u_dma.burst.beat_q == '0),
    .header_slot(u_dma.burst.job_head.slot),
    // Word 7 bits 31:16 of the first beat
    .header_fit_id(m_axi_wdata[7*32+16+:FIT_ID_W]),
    .ref_open(timing_ref_open),
    .ref_close(timing_ref_close),
    .ref_sample(cond_ref_valid[0]),
    .ref_index(cond_cbuf_tag[0].index)
);

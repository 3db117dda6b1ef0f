// ----------------------------------------------------------------------------
// hrs_cube_fetch_checker.sv : AR and R channel assertions of the cube fetch
// ----------------------------------------------------------------------------

module hrs_cube_fetch_checker
  import hrs_frame_pkg::*;
#(
    parameter int TAG_DEPTH = 64
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [      FP_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                    7:0] m_axi_arlen,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready,
    input logic [$clog2(TAG_DEPTH+1)-1:0] tag_count,
    input logic [                    1:0] half_claim_q,
    input logic                           fetch_turn_beat_valid,
    input logic                           fetch_turn_beat_half,
    input logic                           fetch_turn_tile_valid,
    input logic                           fetch_turn_tile_half,
    input logic                           fetch_job_hdr_valid,
    input logic                           fetch_job_hdr_done
);

  // ==========================================================================
  // Bursts as the AXI channels show them
  // ==========================================================================

  logic       ar_hs;
  logic       r_hs;
  logic       ar_waiting_q;
  logic       ar_new;
  logic       after_reset_q;
  int         offered;
  int         completed;
  int         beat;
  logic [7:0] length_model  [$];
  logic [7:0] r_length;
  logic       r_known;

  assign ar_hs  = m_axi_arvalid && m_axi_arready;
  assign r_hs   = m_axi_rvalid && m_axi_rready;
  assign ar_new = m_axi_arvalid && !ar_waiting_q;

  always_comb begin
    r_known  = length_model.size() != 0;
    r_length = r_known ? length_model[0] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting_q  <= 1'b0;
      after_reset_q <= 1'b0;
      offered       <= 0;
      completed     <= 0;
      beat          <= 0;
      length_model.delete();
    end else begin
      ar_waiting_q  <= m_axi_arvalid && !m_axi_arready;
      after_reset_q <= 1'b1;
      offered       <= offered + int'(ar_new);
      completed     <= completed + int'(r_hs && m_axi_rlast);
      if (r_hs) begin
        beat <= m_axi_rlast ? 0 : beat + 1;
      end
      if (ar_hs) begin
        length_model.push_back(m_axi_arlen);
      end
      if (r_hs && m_axi_rlast && length_model.size() != 0) begin
        void'(length_model.pop_front());
      end
    end
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================

  arlen_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= 8'd15)
  else $error("%m: ARLEN %0d", m_axi_arlen);

  ar_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 8'(m_axi_araddr[11:5]) + m_axi_arlen <= 8'd127)
  else $error("%m: burst at %h of %0d beats crosses 4 KB", m_axi_araddr, int'(m_axi_arlen) + 1);

  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("%m: AR burst changed or withdrawn before ARREADY");

  // The tag queue counts every burst from its offer to its last beat, and
  // also the one burst that the address skid buffer may hold behind the port
  outstanding_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(tag_count) - (offered + int'(ar_new) - completed) inside {0, 1})
  else
    $error(
        "%m: %0d tags for %0d bursts outstanding", tag_count, offered + int'(ar_new) - completed
    );

  outstanding_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tag_count) <= FP_MAX_OUTSTANDING_READS)
  else $error("%m: %0d bursts outstanding", tag_count);

  // ==========================================================================
  // Read data
  // ==========================================================================

  rready_a :
  assert property (@(posedge clk) disable iff (!rst_n) after_reset_q |-> m_axi_rready)
  else $error("%m: RREADY low outside reset");

  r_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) r_hs |-> r_known)
  else $error("%m: read beat without a burst taken");

  rlast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_hs && r_known |-> m_axi_rlast == (beat == int'(r_length)))
  else
    $error(
        "%m: RLAST %0d on beat %0d of a burst of %0d beats",
        m_axi_rlast,
        beat + 1,
        int'(r_length) + 1
    );

  // ==========================================================================
  // Tile halves and headers
  // ==========================================================================

  beat_claimed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_turn_beat_valid |-> half_claim_q[fetch_turn_beat_half])
  else $error("%m: beat into half %0d, which the fetch does not hold", fetch_turn_beat_half);

  tile_claimed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_turn_tile_valid |-> half_claim_q[fetch_turn_tile_half])
  else
    $error("%m: tile handed over in half %0d, which the fetch does not hold", fetch_turn_tile_half);

  hdr_done_after_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_job_hdr_done |-> !fetch_job_hdr_valid)
  else $error("%m: header pass done in the cycle of a header");

endmodule

bind hrs_cube_fetch hrs_cube_fetch_checker #(
    .TAG_DEPTH(TAG_DEPTH)
) fetch_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .m_axi_araddr         (m_axi_araddr),
    .m_axi_arlen          (m_axi_arlen),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_rlast          (m_axi_rlast),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .tag_count            (tag_count),
    .half_claim_q         (half_claim_q),
    .fetch_turn_beat_valid(fetch_turn_beat_valid),
    .fetch_turn_beat_half (fetch_turn_beat.half),
    .fetch_turn_tile_valid(fetch_turn_tile_valid),
    .fetch_turn_tile_half (fetch_turn_tile_half),
    .fetch_job_hdr_valid  (fetch_job_hdr_valid),
    .fetch_job_hdr_done   (fetch_job_hdr_done)
);

// ----------------------------------------------------------------------------
// hrs_dma_frames.sv : frames in flight and completion records
// ----------------------------------------------------------------------------

module hrs_dma_frames
  import hrs_pkg::*;
#(
    parameter int FRAMES  = 8,
    parameter int FRAME_W = $clog2(FRAMES)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Frame start
    input  logic                          timing_desc_take,
    input  logic            [       31:0] timing_frame_number,
    input  hrs_desc_t                     regs_desc_head,
    output logic                          frames_full,
    // Frame end
    input  logic                          timing_dma_frame_end,
    input  hrs_frame_end_t                timing_dma_frame_end_info,
    // Lookup by frame number
    input  logic            [       31:0] frames_lookup_number,
    output logic                          frames_lookup_found,
    output logic            [FRAME_W-1:0] frames_lookup_index,
    // Descriptor and number by index
    input  logic            [FRAME_W-1:0] frames_desc_index,
    output hrs_desc_t                     frames_desc,
    input  logic            [FRAME_W-1:0] frames_number_index,
    output logic            [       31:0] frames_number,
    // Write responses
    input  logic                          frames_resp_valid,
    input  logic            [FRAME_W-1:0] frames_resp_index,
    input  logic                          frames_resp_header,
    input  logic                          frames_resp_error,
    // Completion
    output logic                          dma_regs_cpl_valid,
    output hrs_completion_t               dma_regs_cpl,
    output logic                          dma_regs_cpl_irq
);

  // ==========================================================================
  // Table
  // ==========================================================================

  logic      [ FRAMES-1:0]       entry_valid_q;
  logic      [ FRAMES-1:0]       entry_ended_q;
  logic      [ FRAMES-1:0][31:0] entry_frame_q;
  hrs_desc_t [ FRAMES-1:0]       entry_desc_q;
  logic      [ FRAMES-1:0][15:0] entry_opened_q;
  logic      [ FRAMES-1:0][15:0] entry_dropped_q;
  logic      [ FRAMES-1:0][15:0] entry_expected_q;
  logic      [ FRAMES-1:0][15:0] entry_done_q;
  logic      [ FRAMES-1:0][15:0] entry_errors_q;

  logic      [FRAME_W-1:0]       head_q;
  logic      [FRAME_W-1:0]       tail_q;
  logic                          allocate;
  logic                          complete;
  logic                          full_q;

  assign allocate = timing_desc_take;

  // ==========================================================================
  // Lookups
  // ==========================================================================

  logic [FRAMES-1:0] lookup_hit;
  logic [FRAMES-1:0] end_hit;

  always_comb begin
    frames_lookup_found = 1'b0;
    frames_lookup_index = '0;
    for (int f = 0; f < FRAMES; f++) begin
      lookup_hit[f] = entry_valid_q[f] && entry_frame_q[f] == frames_lookup_number;
      end_hit[f] = entry_valid_q[f] && !entry_ended_q[f] &&
          entry_frame_q[f] == timing_dma_frame_end_info.frame;
      if (lookup_hit[f]) begin
        frames_lookup_found = 1'b1;
        frames_lookup_index = FRAME_W'(f);
      end
    end
  end

  assign frames_desc   = entry_desc_q[frames_desc_index];
  assign frames_number = entry_frame_q[frames_number_index];

  // ==========================================================================
  // Entries
  // ==========================================================================

  for (genvar f = 0; f < FRAMES; f++) begin : g_entry
    logic allocate_here;
    logic end_here;
    logic resp_here;

    assign allocate_here = allocate && tail_q == FRAME_W'(f);
    assign end_here = timing_dma_frame_end && end_hit[f];
    assign resp_here = frames_resp_valid && frames_resp_index == FRAME_W'(f);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q[f] <= 1'b0;
      end else if (allocate_here) begin
        entry_valid_q[f] <= 1'b1;
      end else if (complete && head_q == FRAME_W'(f)) begin
        entry_valid_q[f] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_frame_q[f] <= '0;
        entry_desc_q[f]  <= '0;
      end else if (allocate_here) begin
        entry_frame_q[f] <= timing_frame_number;
        entry_desc_q[f]  <= regs_desc_head;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_ended_q[f]    <= 1'b0;
        entry_opened_q[f]   <= '0;
        entry_dropped_q[f]  <= '0;
        entry_expected_q[f] <= '0;
      end else if (allocate_here) begin
        entry_ended_q[f] <= 1'b0;
      end else if (end_here) begin
        entry_ended_q[f] <= 1'b1;
        entry_opened_q[f] <= timing_dma_frame_end_info.opened;
        entry_dropped_q[f] <= timing_dma_frame_end_info.dropped;
        entry_expected_q[f] <= timing_dma_frame_end_info.opened - timing_dma_frame_end_info.dropped;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_done_q[f]   <= '0;
        entry_errors_q[f] <= '0;
      end else if (allocate_here) begin
        entry_done_q[f]   <= '0;
        entry_errors_q[f] <= '0;
      end else if (resp_here) begin
        entry_done_q[f]   <= entry_done_q[f] + 16'(frames_resp_header);
        entry_errors_q[f] <= entry_errors_q[f] + 16'(frames_resp_error);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (allocate) begin
      tail_q <= tail_q + FRAME_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (complete) begin
      head_q <= head_q + FRAME_W'(1);
    end
  end

  // Full flag, registered for chirp timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else if (allocate && !complete && tail_q + FRAME_W'(1) == head_q) begin
      full_q <= 1'b1;
    end else if (complete && !allocate) begin
      full_q <= 1'b0;
    end
  end

  assign frames_full = full_q;

  // ==========================================================================
  // Completion, in frame order
  // ==========================================================================

  // The head waits one cycle after its last response so the counters it
  // reports have settled.
  assign complete = entry_valid_q[head_q] && entry_ended_q[head_q] &&
      entry_done_q[head_q] == entry_expected_q[head_q] &&
      !(frames_resp_valid && frames_resp_index == head_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_regs_cpl_valid <= 1'b0;
      dma_regs_cpl       <= '0;
      dma_regs_cpl_irq   <= 1'b0;
    end else begin
      dma_regs_cpl_valid <= complete;
      if (complete) begin
        dma_regs_cpl.frame   <= entry_frame_q[head_q];
        dma_regs_cpl.written <= entry_done_q[head_q];
        dma_regs_cpl.dropped <= entry_dropped_q[head_q];
        dma_regs_cpl.missing <= entry_desc_q[head_q].chirp_count - entry_opened_q[head_q];
        dma_regs_cpl.errors  <= entry_errors_q[head_q];
        dma_regs_cpl_irq     <= entry_desc_q[head_q].irq_enable;
      end
    end
  end

endmodule

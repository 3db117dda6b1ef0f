// ----------------------------------------------------------------------------
// hrs_frame_job_checker.sv : job sequencer copies, start rule and records
// ----------------------------------------------------------------------------

module hrs_frame_job_checker
  import hrs_frame_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          range_done_valid,
    input logic         [          31:0] range_done_number,
    input logic                          range_active,
    input logic                          range_active_s2,
    input logic                          range_done_valid_s3,
    input logic         [          31:0] range_done_number_s3,
    input logic         [          31:0] job_regs_last_frame,
    input logic                          job_regs_last_valid,
    input logic                          job_regs_range_active_s2,
    input logic                          regs_job_valid,
    // Only a few fields of the head, the record and the status are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input hrs_job_t                      regs_job_head,
    input logic                          job_regs_pop,
    input logic                          regs_job_flush,
    input logic                          job_regs_cpl_valid,
    input hrs_job_cpl_t                  job_regs_cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    input hrs_job_run_t [JOB_COPIES-1:0] job_run,
    input logic                          job_fetch_hdr_valid,
    input logic                          job_fetch_hdr_copy,
    input logic                          fetch_job_hdr_ready,
    input logic                          job_fetch_tile_valid,
    input hrs_tile_t                     job_fetch_tile,
    input logic                          fetch_job_tile_ready,
    input logic                          fetch_job_lookup_valid,
    input logic                          fetch_job_lookup_copy,
    input logic                          fetch_job_reads_done,
    input logic                          write_job_done,
    input logic                          write_job_done_copy,
    input logic         [JOB_COPIES-1:0] busy_q,
    input logic                          next_copy_q,
    input logic                          pass_copy_q,
    input logic                          pass_finish,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [           1:0] job_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          head_start,
    input logic                          head_reject,
    input logic                          head_flush
);

  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  // ==========================================================================
  // Models
  // ==========================================================================

  logic                        model_active_s1;
  logic                        model_active_s2;
  logic [           2:0]       model_strobe_s;
  logic [           2:0][31:0] model_number_s;
  logic [          31:0]       model_last_frame;
  logic                        model_last_valid;
  int                          model_in_flight;
  logic                        model_reads_done;
  logic                        model_started;
  logic                        model_last_copy;
  logic [JOB_COPIES-1:0]       model_fixed;
  logic [          15:0]       model_done_id;
  logic                        model_done_q;
  logic                        model_leave_q;
  int                          model_head_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_last_valid <= 1'b0;
      model_last_frame <= '0;
      model_in_flight  <= 0;
      model_reads_done <= 1'b0;
      model_started    <= 1'b0;
      model_last_copy  <= 1'b0;
      model_done_q     <= 1'b0;
      model_leave_q    <= 1'b0;
      model_done_id    <= '0;
      model_head_age   <= 0;
    end else begin
      model_head_age <= !regs_job_valid || job_regs_pop ? 0 : model_head_age + 1;
      if (!model_active_s2) begin
        model_last_valid <= 1'b0;
      end else if (model_strobe_s[2]) begin
        model_last_valid <= 1'b1;
        model_last_frame <= model_number_s[2];
      end
      model_in_flight <= model_in_flight + int'(head_start) -
          int'(job_regs_cpl_valid && job_regs_cpl.status == JOB_DONE);
      if (head_start) begin
        model_reads_done <= 1'b0;
        model_started    <= 1'b1;
        model_last_copy  <= next_copy_q;
      end else if (fetch_job_reads_done) begin
        model_reads_done <= 1'b1;
      end
      model_done_q  <= write_job_done;
      model_leave_q <= head_reject || head_flush;
      if (write_job_done) begin
        model_done_id <= job_run[write_job_done_copy].id;
      end
    end
  end

  // Two synchronizer stages of range_active and three stages of the
  // completion, every valid bit cleared by the reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_active_s1 <= 1'b0;
      model_active_s2 <= 1'b0;
      model_strobe_s  <= '0;
    end else begin
      model_active_s1 <= range_active;
      model_active_s2 <= model_active_s1;
      model_strobe_s  <= {model_strobe_s[1:0], range_done_valid};
    end
  end

  always @(posedge clk) model_number_s <= {model_number_s[1:0], range_done_number};

  // Descriptor fields, without the header results
  function automatic hrs_job_run_t descriptor(input hrs_job_run_t run);
    hrs_job_run_t fields;
    fields             = run;
    fields.frame_exp   = '0;
    fields.missing     = '0;
    fields.all_missing = 1'b0;
    return fields;
  endfunction

  // ==========================================================================
  // Jobs in flight
  // ==========================================================================

  in_flight_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_in_flight <= 2 && model_in_flight == $countones(
      busy_q
  ))
  else $error("%m: %0d jobs in flight, %b busy", model_in_flight, busy_q);

  copies_in_turn_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_start && model_started |-> next_copy_q != model_last_copy)
  else $error("%m: start took copy %0d twice in a row", next_copy_q);

  start_free_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_start |-> !busy_q[next_copy_q])
  else $error("%m: start on copy %0d in flight", next_copy_q);

  // Header results are fixed from the cycle after their pass ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_fixed <= '0;
    end else begin
      for (int copy = 0; copy < JOB_COPIES; copy++) begin
        if (head_start && next_copy_q == copy[0]) begin
          model_fixed[copy] <= 1'b0;
        end else if (pass_finish && pass_copy_q == copy[0]) begin
          model_fixed[copy] <= 1'b1;
        end
      end
    end
  end

  for (genvar copy = 0; copy < JOB_COPIES; copy++) begin : g_copy
    descriptor_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) busy_q[copy] && $past(
        busy_q[copy]
    ) |-> descriptor(
        job_run[copy]
    ) == descriptor(
        $past(job_run[copy])
    ))
    else $error("%m: job_run[%0d] changed while its job is in flight", copy);

    results_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) busy_q[copy] && model_fixed[copy] && $past(
        model_fixed[copy]
    ) |-> $stable(
        job_run[copy].frame_exp
    ) && $stable(
        job_run[copy].missing
    ) && $stable(
        job_run[copy].all_missing
    ))
    else $error("%m: header results of copy %0d changed after the pass", copy);
  end

  // ==========================================================================
  // Range processor completion
  // ==========================================================================

  // With range_active driven on clock edges the synchronizer is a delay of
  // two cycles, cleared by the reset
  active_delay_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_active_s2 == model_active_s2 && job_regs_range_active_s2 == range_active_s2)
  else $error("%m: synchronized range_active %0d, expected %0d", range_active_s2, model_active_s2);

  strobe_stages_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_done_valid_s3 == model_strobe_s[2] &&
      (!model_strobe_s[2] || range_done_number_s3 == model_number_s[2]))
  else $error("%m: completion stage 3 does not hold the strobe of three cycles before");

  last_frame_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_regs_last_frame != $past(
      job_regs_last_frame
  ) |-> $past(
      range_done_valid_s3 && range_active_s2
  ))
  else $error("%m: LAST_FRAME changed to %h without a completion taken", job_regs_last_frame);

  last_valid_set_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_regs_last_valid && !$past(
      job_regs_last_valid
  ) |-> $past(
      range_done_valid_s3 && range_active_s2
  ))
  else $error("%m: LAST_FRAME valid set without a completion taken");

  last_valid_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n) !range_active_s2 |=> !job_regs_last_valid)
  else $error("%m: LAST_FRAME valid after a cycle of range_active_s2 low");

  last_model_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_regs_last_valid == model_last_valid && job_regs_last_frame == model_last_frame)
  else
    $error(
        "%m: LAST_FRAME %h valid %0d, expected %h valid %0d",
        job_regs_last_frame,
        job_regs_last_valid,
        model_last_frame,
        model_last_valid
    );

  // ==========================================================================
  // Start rule and queue
  // ==========================================================================

  start_rule_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_start |-> regs_job_valid && !regs_job_flush &&
      (!regs_job_head.wait_frame ||
       (model_last_valid && (model_last_frame - regs_job_head.frame) < 32'h8000_0000)) &&
      (model_in_flight == 0 || (model_in_flight == 1 && model_reads_done)))
  else $error("%m: job %h started before its start rule held", regs_job_head.id);

  pop_only_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_regs_pop |-> regs_job_valid)
  else $error("%m: pop of an empty job queue");

  one_way_out_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {head_start, head_reject, head_flush}
  ))
  else $error("%m: the head left the queue two ways");

  // ==========================================================================
  // Modes and slot tables
  // ==========================================================================

  localparam int TDM_DECIDE_AGE = 3;

  function automatic bit slot_table_legal(input logic [SLOT_COUNT_W-1:0] slots,
                                          input logic [MAX_SLOTS-1:0][TX_W-1:0] slot_tx);
    int count[2**TX_W];
    count = '{default: 0};
    if (slots == '0 || slots > SLOT_COUNT_W'(MAX_SLOTS)) return 1'b0;
    for (int slot = 0; slot < int'(slots); slot++) begin
      if (slot_tx[slot] >= slots) return 1'b0;
      count[slot_tx[slot]]++;
      if (count[slot_tx[slot]] > 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  start_mode_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_start |-> regs_job_head.mode != 2'd3 &&
      (regs_job_head.mode == MODE_PLAIN || slot_table_legal(
      regs_job_head.slots, regs_job_head.slot_tx
  )))
  else
    $error(
        "%m: job %h started with MODE %0d or an illegal slot table",
        regs_job_head.id,
        regs_job_head.mode
    );

  tdm_decided_late_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_start || head_reject) && regs_job_head.mode == MODE_TDM |->
      model_head_age >= TDM_DECIDE_AGE)
  else
    $error(
        "%m: TDM job %h left the head %0d cycles after it arrived", regs_job_head.id, model_head_age
    );

  // M_s divides M in TDM and equals it otherwise
  for (genvar copy = 0; copy < JOB_COPIES; copy++) begin : g_slot_chirps
    slot_chirps_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[copy] |-> (job_run[copy].mode == MODE_TDM ?
        32'(job_run[copy].slot_chirps) * 32'(job_run[copy].slots) == 32'(job_run[copy].chirps) &&
        job_run[copy].slot_chirps != '0 &&
        32'(job_run[copy].slot_chirps) <= (32'd1 << job_run[copy].log2nd) :
        job_run[copy].slot_chirps == job_run[copy].chirps))
    else
      $error(
          "%m: copy %0d holds M_s %0d for M %0d and T %0d",
          copy,
          job_run[copy].slot_chirps,
          job_run[copy].chirps,
          job_run[copy].slots
      );
  end

  // ==========================================================================
  // Completions
  // ==========================================================================

  // Each record leaves in the cycle after its job finished, a done job
  // ahead of a job leaving the queue
  completion_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_regs_cpl_valid == (model_done_q || model_leave_q) &&
      !(model_done_q && model_leave_q))
  else $error("%m: completion not in the cycle after its job finished");

  completion_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_regs_cpl_valid |-> (job_regs_cpl.status == JOB_DONE) == model_done_q &&
      (!model_done_q || job_regs_cpl.id == model_done_id))
  else $error("%m: completion %h is not the job that finished", job_regs_cpl.id);

  done_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_job_done |-> busy_q[write_job_done_copy])
  else $error("%m: done for copy %0d, which is not in flight", write_job_done_copy);

  // ==========================================================================
  // Handshakes and lookups
  // ==========================================================================

  header_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fetch_hdr_valid && !fetch_job_hdr_ready |=> job_fetch_hdr_valid && $stable(
      job_fetch_hdr_copy
  ))
  else $error("%m: header request withdrawn or changed");

  tile_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fetch_tile_valid && !fetch_job_tile_ready |=> job_fetch_tile_valid && $stable(
      job_fetch_tile
  ))
  else $error("%m: tile withdrawn or changed while waiting");

  tile_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fetch_tile_valid |-> busy_q[job_fetch_tile.copy] &&
      job_fetch_tile.bin_count != '0 && job_fetch_tile.bin_count <= job_run[job_fetch_tile.copy].tile_bins)
  else $error("%m: tile of an idle copy or of %0d bins", job_fetch_tile.bin_count);

  lookup_outside_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_job_lookup_valid |-> !(job_regs_status[1] && fetch_job_lookup_copy == pass_copy_q))
  else $error("%m: lookup of copy %0d during its header pass", fetch_job_lookup_copy);

  status_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> busy_q == '0 && !job_fetch_hdr_valid &&
                   !job_fetch_tile_valid && !job_regs_cpl_valid)
  else $error("%m: job in flight or request during reset");

endmodule

bind hrs_frame_job hrs_frame_job_checker job_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .range_done_valid        (range_done_valid),
    .range_done_number       (range_done_number),
    .range_active            (range_active),
    .range_active_s2         (range_active_s2),
    .range_done_valid_s3     (range_done_valid_s3),
    .range_done_number_s3    (range_done_number_s3),
    .job_regs_last_frame     (job_regs_last_frame),
    .job_regs_last_valid     (job_regs_last_valid),
    .job_regs_range_active_s2(job_regs_range_active_s2),
    .regs_job_valid          (regs_job_valid),
    .regs_job_head           (regs_job_head),
    .job_regs_pop            (job_regs_pop),
    .regs_job_flush          (regs_job_flush),
    .job_regs_cpl_valid      (job_regs_cpl_valid),
    .job_regs_cpl            (job_regs_cpl),
    .job_run                 (job_run),
    .job_fetch_hdr_valid     (job_fetch_hdr_valid),
    .job_fetch_hdr_copy      (job_fetch_hdr_copy),
    .fetch_job_hdr_ready     (fetch_job_hdr_ready),
    .job_fetch_tile_valid    (job_fetch_tile_valid),
    .job_fetch_tile          (job_fetch_tile),
    .fetch_job_tile_ready    (fetch_job_tile_ready),
    .fetch_job_lookup_valid  (fetch_job_lookup_valid),
    .fetch_job_lookup_copy   (fetch_job_lookup_copy),
    .fetch_job_reads_done    (fetch_job_reads_done),
    .write_job_done          (write_job_done),
    .write_job_done_copy     (write_job_done_copy),
    .busy_q                  (busy_q),
    .next_copy_q             (next_copy_q),
    .pass_copy_q             (pass_copy_q),
    .pass_finish             (pass_state_q == PASS_FINISH),
    .job_regs_status         (job_regs_status),
    .head_start              (head_start),
    .head_reject             (head_reject),
    .head_flush              (head_flush)
);

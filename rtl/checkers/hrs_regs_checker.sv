// ----------------------------------------------------------------------------
// hrs_regs_checker.sv : APB protocol, register file and queue assertions
// ----------------------------------------------------------------------------

module hrs_regs_checker
  import hrs_pkg::*;
#(
    parameter int LOG2_NMAX = 11
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pwrite,
    input logic          [APB_ADDR_W-1:0] apb_paddr,
    input logic          [APB_DATA_W-1:0] apb_pwdata,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    input logic          [APB_DATA_W-1:0] apb_prdata,
    input logic                           irq,
    input logic          [     N_IRQ-1:0] irq_status,
    input logic          [     N_IRQ-1:0] irq_enable,
    input logic                           win_read_start,
    input logic                           regs_win_en,
    input logic                           regs_win_bank,
    input logic          [           1:0] cbuf_regs_window_busy,
    input logic                           basis_read_start,
    input logic                           regs_basis_en,
    input logic                           regs_basis_matrix,
    input logic                           regs_basis_bank,
    input logic          [ LOG2_NMAX+2:0] regs_basis_addr,
    input logic          [           1:0] cbuf_regs_basis_busy,
    input logic          [           1:0] est_regs_basis_busy,
    input logic          [           1:0] timing_regs_window_claim,
    input logic          [           1:0] timing_regs_basis_claim,
    input logic          [           1:0] basis_loaded,
    input logic                           timing_regs_err_valid,
    input logic                           regs_timing_err_ready,
    input logic                           dma_regs_err_valid,
    input logic                           regs_dma_err_ready,
    input logic                           est_regs_err_valid,
    input logic                           regs_est_err_ready,
    input logic          [           2:0] desc_count,
    input logic          [           2:0] cpl_count,
    input logic          [           4:0] err_count,
    input logic          [     N_IRQ-1:0] apb_pwdata_irq,
    input logic                           seq_frame_pulse,
    input logic                           desc_taken,
    input logic                           cfg_hit,
    input logic                           dma_regs_cpl_valid,
    input hrs_err_code_e                  timing_err_code,
    input hrs_err_code_e                  dma_err_code,
    input hrs_err_code_e                  est_err_code,
    input logic          [           3:0] apb_pstrb,
    input logic                           desc_push,
    input hrs_desc_t                      desc_push_data,
    input hrs_desc_t                      desc_staged,
    input logic                           cpl_pop,
    input logic                           err_pop,
    input logic                           ovf_clear,
    input logic                           err_overflow,
    input logic                           err_lost,
    input logic          [  STREAM_W+2:0] timing_regs_err_lost,
    input logic          [APB_DATA_W-1:0] setup_wdata,
    input logic          [CBUF_ENTRY_W:0] entries_used
);

  // ==========================================================================
  // APB
  // ==========================================================================

  // The first edge of the simulation is not checked. A reset synchronizer
  // that starts at zero gives the flops behind it no reset edge, so they
  // keep their start values until that clock edge.
  logic clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  ready_low_in_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> !apb_pready && !irq)
  else $error("%m: pready or irq high in reset");

  slverr_only_at_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("%m: pslverr outside the last access cycle");

  rdata_only_on_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_psel && !apb_pwrite) |-> apb_prdata == '0)
  else $error("%m: read data driven outside a completing read");

  // The master must hold the access until it completes
  master_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable &&
      $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ))
  else $error("%m: access changed while waiting");

  // A write's access phase reads the data taken in its setup phase
  write_data_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable && apb_pwrite ##1 apb_psel && apb_penable |-> $stable(
      apb_pwdata
  ))
  else $error("%m: write data changed from the setup phase to the access phase");

  table_read_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_read_start || basis_read_start |-> !apb_pready ##1 apb_pready)
  else $error("%m: table read without exactly one wait state");

  // ==========================================================================
  // Window table and interrupt
  // ==========================================================================

  window_write_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_win_en |-> !cbuf_regs_window_busy[regs_win_bank]
                      && !timing_regs_window_claim[regs_win_bank])
  else $error("%m: window access to a bank in use");

  // The host and the estimator never meet on a basis or matrix bank
  basis_access_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_basis_en |-> !cbuf_regs_basis_busy[regs_basis_bank]
                        && !est_regs_basis_busy[regs_basis_bank]
                        && !timing_regs_basis_claim[regs_basis_bank])
  else $error("%m: basis table access to a bank in use");

  matrix_index_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_basis_en && regs_basis_matrix |-> regs_basis_addr < (LOG2_NMAX + 3)'(72))
  else $error("%m: matrix access at index %0d", regs_basis_addr);

  irq_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("%m: irq disagrees with status and enable");

  // ==========================================================================
  // Error sources and queues
  // ==========================================================================

  one_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        timing_regs_err_valid && regs_timing_err_ready,
        dma_regs_err_valid && regs_dma_err_ready,
        est_regs_err_valid && regs_est_err_ready
      }
  ))
  else $error("%m: more than one error record taken in a cycle");

  timing_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_regs_err_valid |-> !regs_dma_err_ready && !regs_est_err_ready)
  else $error("%m: another source ahead of chirp timing");

  queue_bounds_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_count <= 3'd4 && cpl_count <= 3'd4 && err_count <= 5'd16)
  else $error("%m: queue over its depth");

  // ==========================================================================
  // Queue accesses (twins of the regs proofs)
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] STATUS_OFFSET = 'h00C;
  localparam logic [APB_ADDR_W-1:0] DESC_BASE_OFFSET = 'h040;
  localparam logic [APB_ADDR_W-1:0] DESC_CSTRIDE_OFFSET = 'h044;
  localparam logic [APB_ADDR_W-1:0] DESC_HSTRIDE_OFFSET = 'h048;
  localparam logic [APB_ADDR_W-1:0] DESC_PUSH_OFFSET = 'h04C;
  localparam logic [APB_ADDR_W-1:0] CPL_POP_OFFSET = 'h05C;
  localparam logic [APB_ADDR_W-1:0] ERR_POP_OFFSET = 'h068;
  localparam logic [APB_ADDR_W-1:0] ERR_STATUS_OFFSET = 'h06C;

  logic        access_done;
  logic        access_write;
  logic        access_write_ok;
  logic        access_read;
  logic        psel_q;
  logic        access_done_q;
  logic [31:0] base_model;
  logic [31:0] chirp_stride_model;
  logic [31:0] channel_stride_model;
  logic        record_lost;
  logic        record_lost_q;
  logic        overflow_model;

  assign access_done     = apb_psel && apb_penable && apb_pready;
  assign access_write    = access_done && apb_pwrite;
  assign access_write_ok = access_write && !apb_pslverr;
  assign access_read     = access_done && !apb_pwrite;

  // COUNT and IRQ are not staged
  logic unused_ok;
  assign unused_ok = ^{desc_staged.chirp_count, desc_staged.irq_enable};

  // Sampled through reset too, so that an access started in reset is seen
  always @(posedge clk) begin
    psel_q        <= apb_psel;
    access_done_q <= access_done;
  end

  // Records lost by the log or by chirp timing set the overflow flag, and a
  // loss wins over a clearing write in the same cycle
  assign record_lost = err_lost || timing_regs_err_lost != '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_lost_q  <= 1'b0;
      overflow_model <= 1'b0;
    end else begin
      record_lost_q <= record_lost;
      if (record_lost) begin
        overflow_model <= 1'b1;
      end else if (access_write_ok && apb_paddr == ERR_STATUS_OFFSET && apb_pwdata[8]) begin
        overflow_model <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_model           <= '0;
      chirp_stride_model   <= '0;
      channel_stride_model <= '0;
    end else begin
      if (access_write_ok && apb_paddr == DESC_BASE_OFFSET) begin
        base_model <= apb_pwdata;
      end
      if (access_write_ok && apb_paddr == DESC_CSTRIDE_OFFSET) begin
        chirp_stride_model <= apb_pwdata;
      end
      if (access_write_ok && apb_paddr == DESC_HSTRIDE_OFFSET) begin
        channel_stride_model <= apb_pwdata;
      end
    end
  end

  // The manager rule the proofs assume: an access phase follows a setup
  // phase or a wait state of the same transfer (held by master_holds_a)
  access_after_setup_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_penable |-> apb_psel && psel_q && !access_done_q)
  else $error("%m: access phase without its setup phase");

  setup_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pwrite |-> setup_wdata == apb_pwdata)
  else $error("%m: access phase write data differs from the setup-phase copy");

  // A frame start that takes a descriptor makes room in the same cycle
  desc_push_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == DESC_PUSH_OFFSET &&
      ((desc_count == 3'd4 && !desc_taken) || apb_pwdata[15:0] == '0) |-> apb_pslverr && !desc_push)
  else $error("%m: descriptor push to a full queue or of COUNT zero not refused");

  desc_push_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == DESC_PUSH_OFFSET && apb_pstrb == 4'hF &&
      (desc_count != 3'd4 || desc_taken) && apb_pwdata[15:0] != '0 |-> !apb_pslverr && desc_push)
  else $error("%m: descriptor push with room refused");

  desc_push_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_push |-> access_write_ok && apb_paddr == DESC_PUSH_OFFSET)
  else $error("%m: descriptor pushed without a write of DESC_PUSH");

  desc_staged_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_staged.base == base_model && desc_staged.chirp_stride == chirp_stride_model &&
      desc_staged.channel_stride == channel_stride_model)
  else $error("%m: staged descriptor differs from the last writes");

  desc_push_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_push |-> desc_push_data == {base_model, chirp_stride_model, channel_stride_model,
                                       apb_pwdata[15:0], apb_pwdata[16]})
  else $error("%m: pushed descriptor is not the staged one with the written COUNT and IRQ");

  cpl_pop_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == CPL_POP_OFFSET && cpl_count == '0 |-> apb_pslverr && !cpl_pop)
  else $error("%m: pop of an empty completion queue not refused");

  cpl_pop_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == CPL_POP_OFFSET && apb_pstrb == 4'hF && cpl_count != '0
      |-> !apb_pslverr && cpl_pop)
  else $error("%m: pop of a completion refused");

  cpl_pop_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_pop |-> access_write_ok && apb_paddr == CPL_POP_OFFSET)
  else $error("%m: completion popped without a write of CPL_POP");

  err_pop_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == ERR_POP_OFFSET && err_count == '0 |-> apb_pslverr && !err_pop)
  else $error("%m: pop of an empty error log not refused");

  err_pop_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == ERR_POP_OFFSET && apb_pstrb == 4'hF && err_count != '0
      |-> !apb_pslverr && err_pop)
  else $error("%m: pop of an error record refused");

  err_pop_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_pop |-> access_write_ok && apb_paddr == ERR_POP_OFFSET)
  else $error("%m: error record popped without a write of ERR_POP");

  ovf_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ovf_clear == (access_write_ok && apb_paddr == ERR_STATUS_OFFSET && apb_pwdata[8]))
  else $error("%m: overflow flag cleared without a write of ERR_STATUS bit 8");

  ovf_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_overflow == overflow_model)
  else $error("%m: overflow flag %0d, expected %0d", err_overflow, overflow_model);

  ovf_irq_a :
  assert property (@(posedge clk) disable iff (!rst_n) record_lost_q |-> irq_status[IRQ_LOG_OVF])
  else $error("%m: LOG_OVF not set after a lost record");

  status_queues_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_read && apb_paddr == STATUS_OFFSET |->
      apb_prdata[8] == (desc_count == 3'd4) && apb_prdata[9] == (desc_count == '0) &&
      apb_prdata[10] == (cpl_count != '0) && apb_prdata[11] == (err_count != '0) &&
      apb_prdata[14:12] == entries_used &&
      apb_prdata[18:16] == desc_count && apb_prdata[22:20] == cpl_count)
  else $error("%m: STATUS queue fields disagree with the queues");

  err_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_read && apb_paddr == ERR_STATUS_OFFSET |->
      apb_prdata == {23'h0, err_overflow, 3'h0, err_count})
  else $error("%m: ERR_STATUS disagrees with the log");

  // ==========================================================================
  // Basis banks loaded
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] BASIS_DATA_OFFSET = 'h07C;
  localparam logic [APB_ADDR_W-1:0] BASIS_LOADED_OFFSET = 'h0CC;

  logic [1:0] bank_busy;
  logic [1:0] bank_busy_q;
  logic [1:0] loaded_model;
  logic [1:0] loaded_q;

  assign bank_busy = cbuf_regs_basis_busy | est_regs_basis_busy | timing_regs_basis_claim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_model <= '0;
    end else if (access_write_ok && apb_paddr == BASIS_LOADED_OFFSET) begin
      loaded_model <= apb_pwdata[1:0];
    end else if (access_write_ok && apb_paddr == BASIS_DATA_OFFSET) begin
      loaded_model[regs_basis_bank] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    bank_busy_q <= bank_busy;
    loaded_q    <= basis_loaded;
  end

  loaded_reset_a :
  assert property (@(posedge clk) clocked && !rst_n |-> basis_loaded == '0)
  else $error("%m: LOADED set in reset");

  loaded_model_a :
  assert property (@(posedge clk) disable iff (!rst_n) basis_loaded == loaded_model)
  else $error("%m: LOADED %b, expected %b from the host writes", basis_loaded, loaded_model);

  // A bank in use keeps its LOADED bit, so a chirp's fit never sees it move
  loaded_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == BASIS_LOADED_OFFSET &&
      ((apb_pwdata[1:0] ^ basis_loaded) & bank_busy) != '0 |-> apb_pslverr)
  else $error("%m: BASIS_LOADED write changing a bank in use not refused");

  loaded_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_paddr == BASIS_LOADED_OFFSET && apb_pstrb == 4'hF &&
      ((apb_pwdata[1:0] ^ basis_loaded) & bank_busy) == '0 |-> !apb_pslverr)
  else $error("%m: BASIS_LOADED write that leaves every bank in use alone refused");

  loaded_still_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((basis_loaded ^ loaded_q) & bank_busy_q) == '0)
  else $error("%m: LOADED of a basis bank in use changed");

  loaded_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_read && !apb_pslverr && apb_paddr == BASIS_LOADED_OFFSET |->
      apb_prdata == 32'(basis_loaded))
  else $error("%m: BASIS_LOADED read disagrees with LOADED");

  loaded_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_read && apb_paddr == STATUS_OFFSET |-> apb_prdata[3:2] == basis_loaded)
  else $error("%m: STATUS bits 3:2 disagree with LOADED");

  loaded_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_write && apb_pslverr && apb_paddr == BASIS_LOADED_OFFSET && apb_pstrb == 4'hF);

  loaded_beside_busy_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_write_ok && apb_paddr == BASIS_LOADED_OFFSET && bank_busy != '0 &&
      apb_pwdata[1:0] != basis_loaded);

  loaded_cleared_by_data_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_write_ok && apb_paddr == BASIS_DATA_OFFSET && basis_loaded[regs_basis_bank]);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  // Offsets of the register map, kept apart from the design's own copy
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS_ADDR = 'h010;
  localparam logic [APB_ADDR_W-1:0] DESC_PUSH_ADDR = 'h04C;
  localparam logic [APB_ADDR_W-1:0] WIN_DATA_ADDR = 'h074;
  localparam logic [APB_ADDR_W-1:0] BASIS_DATA_ADDR = 'h07C;

  localparam int DESC_DEPTH = 4;
  localparam int CPL_DEPTH = 4;
  localparam int ERR_DEPTH = 16;

  logic                      completed;
  logic                      write_done;
  logic                      write_refused;
  logic                      record_taken;
  hrs_err_code_e             record_code;
  logic                      record_logged;
  logic          [N_IRQ-1:0] clear_mask_q;

  assign completed     = apb_psel && apb_penable && apb_pready;
  assign write_done    = completed && apb_pwrite && !apb_pslverr;
  assign write_refused = completed && apb_pwrite && apb_pslverr;

  // Record taken into the log, in the log's own order. Chirp timing's ready
  // is low only while a lost completion is being logged.
  always_comb begin
    record_taken = 1'b1;
    if (!regs_timing_err_ready) begin
      record_code = ERR_CPL_OVF;
    end else if (timing_regs_err_valid) begin
      record_code = timing_err_code;
    end else if (dma_regs_err_valid) begin
      record_code = dma_err_code;
    end else begin
      record_code  = est_err_code;
      record_taken = est_regs_err_valid;
    end
  end

  assign record_logged = record_taken && (err_count != 5'(ERR_DEPTH) || err_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_mask_q <= '0;
    end else begin
      clear_mask_q <= write_done && apb_paddr == IRQ_STATUS_ADDR ? apb_pwdata_irq : '0;
    end
  end

  // Error codes in the log
  log_short_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_SHORT);

  log_long_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_LONG);

  log_misaligned_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_logged && record_code == ERR_MISALIGNED);

  log_late_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_LATE);

  log_stray_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_STRAY);

  log_clip_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_CLIP);

  log_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_DROPPED);

  log_no_desc_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_NO_DESC);

  log_over_count_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_logged && record_code == ERR_OVER_COUNT);

  log_timeout_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_TIMEOUT);

  log_bresp_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_BRESP);

  log_fit_reject_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_logged && record_code == ERR_FIT_REJECT);

  log_stale_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_STALE);

  log_input_wait_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_logged && record_code == ERR_INPUT_WAIT);

  log_cpl_ovf_c :
  cover property (@(posedge clk) disable iff (!rst_n) record_logged && record_code == ERR_CPL_OVF);

  log_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) err_count == 5'(ERR_DEPTH));

  // Descriptor and completion queues
  desc_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) desc_count == 3'(DESC_DEPTH));

  desc_drained_c :
  cover property (@(posedge clk) disable iff (!rst_n) desc_count == '0 && $past(desc_count) != '0);

  desc_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_refused && apb_paddr == DESC_PUSH_ADDR && desc_count == 3'(DESC_DEPTH));

  cpl_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_count == 3'(CPL_DEPTH));

  cpl_lost_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      dma_regs_cpl_valid && cpl_count == 3'(CPL_DEPTH));

  // Pushes into full queues that pop in the same cycle
  desc_push_at_take_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_push && desc_taken && desc_count == 3'(DESC_DEPTH));

  cpl_push_at_pop_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      dma_regs_cpl_valid && cpl_pop && cpl_count == 3'(CPL_DEPTH));

  log_push_at_pop_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_logged && err_pop && err_count == 5'(ERR_DEPTH));

  // Window table and shadows
  window_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_refused && apb_paddr == WIN_DATA_ADDR && cbuf_regs_window_busy[regs_win_bank]);

  basis_refused_busy_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      completed && apb_pslverr && apb_paddr == BASIS_DATA_ADDR
      && (cbuf_regs_basis_busy | est_regs_basis_busy) != '0);

  window_claim_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_refused && apb_paddr == WIN_DATA_ADDR && !cbuf_regs_window_busy[regs_win_bank]
      && timing_regs_window_claim[regs_win_bank]);

  basis_claim_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      completed && apb_pslverr && apb_paddr == BASIS_DATA_ADDR
      && (cbuf_regs_basis_busy | est_regs_basis_busy) == '0 && timing_regs_basis_claim != '0);

  basis_read_c :
  cover property (@(posedge clk) disable iff (!rst_n) basis_read_start);

  shadow_at_pulse_c :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && cfg_hit && seq_frame_pulse);

  // Interrupt
  irq_rise_c :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  // A bit still set after its clearing write was set again in that cycle
  event_beside_clear_c :
  cover property (@(posedge clk) disable iff (!rst_n) |(clear_mask_q & irq_status));

endmodule

bind hrs_regs hrs_regs_checker #(
    .LOG2_NMAX(LOG2_NMAX)
) regs_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .apb_psel                (apb_psel),
    .apb_penable             (apb_penable),
    .apb_pwrite              (apb_pwrite),
    .apb_paddr               (apb_paddr),
    .apb_pwdata              (apb_pwdata),
    .apb_pready              (apb_pready),
    .apb_pslverr             (apb_pslverr),
    .apb_prdata              (apb_prdata),
    .irq                     (irq),
    .irq_status              (irq_status_q),
    .irq_enable              (irq_enable_q),
    .win_read_start          (win_read_start),
    .regs_win_en             (regs_win_en),
    .regs_win_bank           (regs_win_bank),
    .cbuf_regs_window_busy   (cbuf_regs_window_busy),
    .basis_read_start        (basis_read_start),
    .regs_basis_en           (regs_basis_en),
    .regs_basis_matrix       (regs_basis_matrix),
    .regs_basis_bank         (regs_basis_bank),
    .regs_basis_addr         (regs_basis_addr),
    .cbuf_regs_basis_busy    (cbuf_regs_basis_busy),
    .est_regs_basis_busy     (est_regs_basis_busy),
    .timing_regs_window_claim(timing_regs_window_claim),
    .timing_regs_basis_claim (timing_regs_basis_claim),
    .basis_loaded            (basis_loaded_q),
    .timing_regs_err_valid   (timing_regs_err_valid),
    .regs_timing_err_ready   (regs_timing_err_ready),
    .dma_regs_err_valid      (dma_regs_err_valid),
    .regs_dma_err_ready      (regs_dma_err_ready),
    .est_regs_err_valid      (est_regs_err_valid),
    .regs_est_err_ready      (regs_est_err_ready),
    .desc_count              (desc_count),
    .cpl_count               (cpl_count),
    .err_count               (err_count),
    .apb_pwdata_irq          (apb_pwdata[N_IRQ-1:0]),
    .seq_frame_pulse         (seq_frame_pulse),
    .desc_taken              (desc_taken),
    .cfg_hit                 (cfg_hit),
    .dma_regs_cpl_valid      (dma_regs_cpl_valid),
    .timing_err_code         (timing_regs_err.code),
    .dma_err_code            (dma_regs_err.code),
    .est_err_code            (est_regs_err.code),
    .apb_pstrb               (apb_pstrb),
    .desc_push               (log.log_desc_push),
    .desc_push_data          (log.log_desc_data),
    .desc_staged             (desc_staged_q),
    .cpl_pop                 (log.log_cpl_pop),
    .err_pop                 (log.log_err_pop),
    .ovf_clear               (log.log_ovf_clear),
    .err_overflow            (err_overflow),
    .err_lost                (err_lost),
    .timing_regs_err_lost    (timing_regs_err_lost),
    .setup_wdata             (setup_wdata_q),
    .entries_used            (cbuf_regs_entries_used)
);

// ----------------------------------------------------------------------------
// hrs_est_decide.sv : fit decision, profile tracking and fit output
// ----------------------------------------------------------------------------

module hrs_est_decide
  import hrs_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Closed accumulator buffers
    input  logic            [             1:0]       proj_dec_closed,
    output logic                                     dec_proj_read_buffer,
    output logic            [             3:0]       dec_proj_read_row,
    input  logic signed     [            63:0]       proj_dec_read_value,
    output logic                                     dec_proj_release,
    output logic                                     dec_proj_release_buffer,
    // Oldest undecided chirp with an entry and a basis, and its settings
    input  logic                                     queue_dec_valid,
    input  logic            [CBUF_ENTRY_W-1:0]       queue_dec_entry,
    input  logic                                     queue_dec_fitted,
    input  logic                                     queue_dec_buffer,
    input  logic            [            15:0]       queue_dec_jumps,
    input  logic            [       REJ_W-1:0]       queue_dec_close_causes,
    input  logic            [            11:0]       queue_dec_frame,
    input  logic            [            11:0]       queue_dec_chirp,
    input  logic            [   PROFILE_W-1:0]       queue_dec_profile,
    input  logic            [    SAMPLE_W-1:0]       queue_dec_samples,
    input  logic            [             2:0]       queue_dec_order,
    input  logic            [            15:0]       queue_dec_jump_limit,
    input  logic            [            15:0]       queue_dec_hold_limit,
    input  logic            [            31:0]       queue_dec_residual_limit,
    input  logic            [            31:0]       queue_dec_gate_limit,
    input  logic            [             3:0]       queue_dec_track_shift,
    input  logic signed     [            31:0]       queue_dec_phase_scale,
    input  logic                                     queue_dec_basis_bank,
    input  logic                                     queue_dec_reset,
    input  logic            [            15:0]       queue_dec_dropped,
    output logic                                     dec_queue_pop,
    // Chirp without a basis at its triage
    input  logic                                     triage_dec_unfitted,
    input  logic            [CBUF_ENTRY_W-1:0]       triage_dec_entry,
    // Seed coefficients of a chirp-buffer entry
    output logic            [CBUF_ENTRY_W-1:0]       dec_seed_entry,
    input  hrs_coef_t                                seed_dec_coef,
    // Coefficient unit
    output logic                                     dec_coef_start,
    output logic            [             2:0]       dec_coef_order,
    output logic                                     dec_coef_bank,
    output logic signed     [            31:0]       dec_coef_scale,
    output logic signed     [             6:0][31:0] dec_coef_applied,
    input  logic                                     coef_dec_done,
    input  hrs_coef_t                                coef_dec_value,
    // Results
    output logic                                     est_cbuf_fit_valid,
    output logic            [CBUF_ENTRY_W-1:0]       est_cbuf_fit_entry,
    output hrs_fit_status_t                          est_cbuf_fit,
    output hrs_coef_t                                est_cbuf_coef,
    output logic                                     dec_err_valid,
    output hrs_err_rec_t                             dec_err,
    output logic                                     dec_fit_reject,
    output logic                                     dec_fit_accept,
    output logic                                     dec_irq_stale,
    output logic                                     dec_done,
    output logic                                     dec_done_basis_bank,
    output logic                                     dec_busy
);

  localparam int N_TRACK = 7;
  localparam int N_READS = 9;
  localparam int ENERGY = 8;
  localparam int COEF_W = 32;
  localparam int TRACK_W = 48;
  localparam int TRACK_FRAC = 16;
  localparam int TRACK_HALF_W = 24;
  localparam int DIFF_LOW_W = 24;
  localparam int DIFF_W = TRACK_W + 1;
  localparam int SUM_W = 66;
  localparam int SUM_HALF_W = 32;
  localparam int COEF_SHIFT = 25;
  localparam int DRAIN_CYCLES = 6;
  localparam int RESIDUAL_W = 32;
  localparam int RMS_W = 16;
  localparam int DIVIDE_STEPS = RESIDUAL_W;
  localparam int ROOT_STEPS = RMS_W;
  localparam int PARTIAL_W = RMS_W + 1;
  localparam int ROOT_REM_W = PARTIAL_W + 2;
  localparam int STEP_W = $clog2(DIVIDE_STEPS);
  localparam logic [15:0] HOLD_MAX = '1;
  localparam logic [FIT_ID_W-1:0] FIT_ID_LAST = '1;
  localparam logic signed [COEF_W-1:0] COEF_MAX = COEF_W'(32'h7FFF_FFFF);

  typedef enum logic [3:0] {
    S_IDLE     = 4'd0,
    S_READ     = 4'd1,
    S_DRAIN    = 4'd2,
    S_RESIDUAL = 4'd3,
    S_DIVIDE   = 4'd4,
    S_ROOT     = 4'd5,
    S_JUDGE    = 4'd6,
    S_UPDATE   = 4'd7,
    S_COEF     = 4'd8,
    S_WAIT     = 4'd9,
    S_SEND     = 4'd10,
    S_STALE    = 4'd11,
    S_CLOSE    = 4'd12
  } state_e;

  state_e                         state_q;
  logic                           buffer_q;
  logic                           start;
  logic            [   REJ_W-1:0] judge_causes;
  logic                           judge_accept;
  logic                           judge_gate;
  logic            [        15:0] judge_hold;
  logic                           judge_stale;
  hrs_fit_e                       judge_decision;
  hrs_fit_status_t                est_fit_q;
  logic            [SAMPLE_W-1:0] queue_samples_q;

  logic                           read_go;
  logic                           fitted_q;

  // A fitted chirp waits for its buffer to close. A chirp rejected without a
  // fit goes straight to the judgement.
  assign start = state_q == S_IDLE && queue_dec_valid;
  assign read_go = (start && queue_dec_fitted && proj_dec_closed[queue_dec_buffer])
                || (state_q == S_CLOSE && proj_dec_closed[buffer_q]);

  // ==========================================================================
  // Chirp of the decision
  // ==========================================================================

  logic        [CBUF_ENTRY_W-1:0] entry_q;
  logic        [            11:0] frame_q;
  logic        [            11:0] chirp_q;
  logic        [   PROFILE_W-1:0] profile_q;
  logic        [             2:0] order_q;
  logic                           basis_bank_q;
  logic        [            15:0] jump_limit_q;
  logic        [            15:0] hold_limit_q;
  logic        [            31:0] residual_limit_q;
  logic        [            31:0] gate_limit_q;
  logic        [             3:0] track_shift_q;
  logic signed [            31:0] phase_scale_q;
  logic        [       REJ_W-1:0] close_causes_q;
  logic        [            15:0] jumps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fitted_q         <= 1'b0;
      buffer_q         <= 1'b0;
      jumps_q          <= '0;
      entry_q          <= '0;
      frame_q          <= '0;
      chirp_q          <= '0;
      profile_q        <= '0;
      order_q          <= 3'd1;
      basis_bank_q     <= 1'b0;
      jump_limit_q     <= '0;
      hold_limit_q     <= '0;
      residual_limit_q <= '0;
      gate_limit_q     <= '0;
      track_shift_q    <= '0;
      phase_scale_q    <= '0;
      close_causes_q   <= '0;
    end else if (start) begin
      fitted_q         <= queue_dec_fitted;
      buffer_q         <= queue_dec_buffer;
      jumps_q          <= queue_dec_jumps;
      entry_q          <= queue_dec_entry;
      frame_q          <= queue_dec_frame;
      chirp_q          <= queue_dec_chirp;
      profile_q        <= queue_dec_profile;
      order_q          <= queue_dec_order;
      basis_bank_q     <= queue_dec_basis_bank;
      jump_limit_q     <= queue_dec_jump_limit;
      hold_limit_q     <= queue_dec_hold_limit;
      residual_limit_q <= queue_dec_residual_limit;
      gate_limit_q     <= queue_dec_gate_limit;
      track_shift_q    <= queue_dec_track_shift;
      phase_scale_q    <= queue_dec_phase_scale;
      close_causes_q   <= queue_dec_close_causes;
    end
  end

  assign dec_queue_pop = start;

  // ==========================================================================
  // Profile state
  // ==========================================================================

  logic [N_PROFILES-1:0]                            has_fit_q;
  logic [N_PROFILES-1:0]                            stale_q;
  logic [N_PROFILES-1:0][        15:0]              hold_q;
  logic [N_PROFILES-1:0][SAMPLE_W-1:0]              tag_samples_q;
  logic [N_PROFILES-1:0][         2:0]              tag_order_q;
  logic [N_PROFILES-1:0]                            tag_bank_q;
  logic [N_PROFILES-1:0][ N_TRACK-1:0][TRACK_W-1:0] track_q;
  logic [N_PROFILES-1:0][ N_TRACK-1:0][ COEF_W-1:0] good_q;

  // Working copy for the chirp, after a tag change or host reset
  logic                                             cleared;
  logic                                             has_fit_w;
  logic                                             stale_w;
  logic [          15:0]                            hold_w;
  logic [          16:0]                            hold_start;

  // Chirps of the profile dropped since its last decision count as held
  assign hold_start = (cleared ? 17'd0 : {1'b0, hold_q[queue_dec_profile]})
                    + {1'b0, queue_dec_dropped};

  assign cleared = queue_dec_reset
                || tag_samples_q[queue_dec_profile] != queue_dec_samples
                || tag_order_q[queue_dec_profile] != queue_dec_order
                || tag_bank_q[queue_dec_profile] != queue_dec_basis_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_fit_w <= 1'b0;
      stale_w   <= 1'b0;
      hold_w    <= '0;
    end else if (start) begin
      has_fit_w <= has_fit_q[queue_dec_profile] && !cleared;
      stale_w   <= stale_q[queue_dec_profile] && !cleared;
      hold_w    <= hold_start[16] ? HOLD_MAX : hold_start[15:0];
    end
  end


  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic [       3:0] row_q;
  logic [       2:0] drain_q;
  logic [STEP_W-1:0] step_q;
  logic [       2:0] track_index_q;
  logic              reseed_q;
  logic              new_stale_q;
  logic              reject_q;
  logic              accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= S_IDLE;
      row_q         <= '0;
      drain_q       <= '0;
      step_q        <= '0;
      track_index_q <= '0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (read_go) begin
            state_q <= S_READ;
            row_q   <= '0;
          end else if (start && queue_dec_fitted) begin
            state_q <= S_CLOSE;
          end else if (start) begin
            state_q <= S_JUDGE;
          end
        end
        S_CLOSE: begin
          if (read_go) begin
            state_q <= S_READ;
            row_q   <= '0;
          end
        end
        S_READ: begin
          row_q <= row_q + 4'd1;
          if (row_q == 4'(N_READS - 1)) begin
            state_q <= S_DRAIN;
            drain_q <= 3'(DRAIN_CYCLES - 1);
          end
        end
        S_DRAIN: begin
          drain_q <= drain_q - 3'd1;
          if (drain_q == '0) begin
            state_q <= S_RESIDUAL;
          end
        end
        S_RESIDUAL: begin
          state_q <= S_DIVIDE;
          step_q  <= STEP_W'(DIVIDE_STEPS - 1);
        end
        S_DIVIDE: begin
          step_q <= step_q - 1'b1;
          if (step_q == '0) begin
            state_q <= S_ROOT;
            step_q  <= STEP_W'(ROOT_STEPS - 1);
          end
        end
        S_ROOT: begin
          step_q <= step_q - 1'b1;
          if (step_q == '0) begin
            state_q <= S_JUDGE;
          end
        end
        S_JUDGE: begin
          track_index_q <= '0;
          state_q       <= judge_accept ? S_UPDATE : S_COEF;
        end
        S_UPDATE: begin
          track_index_q <= track_index_q + 3'd1;
          if (track_index_q == order_q - 3'd1) begin
            state_q <= S_COEF;
          end
        end
        S_COEF: begin
          state_q <= est_fit_q.decision != FIT_SEED ? S_WAIT : S_SEND;
        end
        S_WAIT: begin
          if (coef_dec_done) begin
            state_q <= S_SEND;
          end
        end
        S_SEND: begin
          state_q <= new_stale_q ? S_STALE : S_IDLE;
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic dec_waiting;
  /* verilator lint_on UNUSEDSIGNAL */

  // The wait for the buffer is not part of the decision time
  assign dec_waiting = state_q == S_CLOSE;
  assign dec_busy    = state_q != S_IDLE && !dec_waiting;

  // ==========================================================================
  // Accumulator read and coefficients
  // ==========================================================================

  logic                                          read_valid_s1;
  logic        [                3:0]             read_row_s1;
  logic signed [               63:0]             read_value_s1;
  logic signed [COEF_SHIFT+COEF_W:0]             rounded;
  logic signed [         COEF_W-1:0]             coef_value;
  logic        [        N_READS-2:0][COEF_W-1:0] coef_q;
  logic        [               63:0]             energy_q;
  logic                                          coef_valid_s2;
  logic        [                2:0]             coef_row_s2;
  logic signed [         COEF_W-1:0]             coef_s2;
  logic signed [        TRACK_W-1:0]             track_s2;

  assign dec_proj_read_buffer = buffer_q;
  assign dec_proj_read_row    = row_q;

  // The release fans out to every accumulator of the buffer, so it leaves a
  // flop, high in the first drain cycle
  logic release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= state_q == S_READ && row_q == 4'(N_READS - 1);
    end
  end

  assign dec_proj_release        = release_q;
  assign dec_proj_release_buffer = buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_row_s1   <= '0;
      read_value_s1 <= '0;
    end else begin
      read_valid_s1 <= state_q == S_READ;
      if (state_q == S_READ) begin
        read_row_s1   <= row_q;
        read_value_s1 <= proj_dec_read_value;
      end
    end
  end

  // c = sat(rnd(acc, 25), 32)
  assign rounded = (COEF_SHIFT + COEF_W + 1)'((65'(read_value_s1) + 65'(2 ** (COEF_SHIFT - 1)))
                                               >>> COEF_SHIFT);

  always_comb begin
    if (rounded > (COEF_SHIFT + COEF_W + 1)'(COEF_MAX)) begin
      coef_value = COEF_MAX;
    end else if (rounded < -(COEF_SHIFT + COEF_W + 1)'(COEF_MAX)) begin
      coef_value = -COEF_MAX;
    end else begin
      coef_value = COEF_W'(rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_q        <= '0;
      energy_q      <= '0;
      coef_valid_s2 <= 1'b0;
      coef_row_s2   <= '0;
      coef_s2       <= '0;
      track_s2      <= '0;
    end else begin
      coef_valid_s2 <= read_valid_s1 && read_row_s1 != 4'(ENERGY);
      if (read_valid_s1 && read_row_s1 == 4'(ENERGY)) begin
        energy_q <= read_value_s1;
      end else if (read_valid_s1) begin
        coef_q[read_row_s1[2:0]] <= coef_value;
        coef_row_s2              <= read_row_s1[2:0];
        coef_s2                  <= coef_value;
      end
      // The tracking filter value is selected a stage ahead of the
      // subtraction, which would not meet the clock behind the 28-way select
      if (read_valid_s1 && read_row_s1 != 4'(ENERGY) && read_row_s1[2:0] != '0) begin
        track_s2 <= track_q[profile_q][read_row_s1[2:0]-3'd1];
      end
    end
  end

  // ==========================================================================
  // Squares and gate distance
  // ==========================================================================

  logic                                                in_order_s2;
  logic                                                square_valid_s3;
  logic                                                square_valid_s4;
  logic                                                square_valid_s5;
  logic signed [                    63:0]              square_s5;
  logic        [               SUM_W-1:0]              square_sum;
  logic                                                gate_valid_s3;
  logic        [                     2:0]              gate_row_s3;
  logic        [            DIFF_LOW_W:0]              diff_low_s3;
  logic signed [                    31:0]              coef_s3;
  logic signed [             TRACK_W-1:0]              track_s3;
  logic                                                gate_valid_s4;
  logic        [                     2:0]              gate_row_s4;
  logic signed [              DIFF_W-1:0]              diff_s4;
  logic signed [             TRACK_W-1:0]              track_s4;
  logic                                                gate_valid_s5;
  logic        [                     2:0]              gate_row_s5;
  logic        [              DIFF_W-2:0]              magnitude_s4;
  logic        [              DIFF_W-2:0]              magnitude_s5;
  logic signed [             TRACK_W-1:0]              track_s5;
  logic signed [             TRACK_W-1:0]              track_step_s5;
  logic                                                gate_valid_s6;
  logic        [                     2:0]              gate_row_s6;
  logic        [        TRACK_HALF_W-1:0]              track_low_s6;
  logic                                                track_carry_s6;
  logic        [TRACK_W-TRACK_HALF_W-1:0]              track_high_s6;
  logic        [TRACK_W-TRACK_HALF_W-1:0]              track_step_high_s6;
  logic        [          TRACK_HALF_W:0]              track_low_sum;
  logic        [             N_TRACK-1:0][TRACK_W-1:0] track_next_q;
  logic        [              DIFF_W-2:0]              distance_max_q;
  logic        [            DIFF_LOW_W:0]              diff_low_now;
  logic signed [   DIFF_W-DIFF_LOW_W-1:0]              diff_high_now;

  // The gate difference c * 2^16 - x is taken in two halves, the upper one
  // with the borrow a cycle later
  assign in_order_s2 = coef_valid_s2 && coef_row_s2 <= order_q;
  assign diff_low_now  = {1'b0, coef_s2[DIFF_LOW_W-TRACK_FRAC-1:0], TRACK_FRAC'(0)}
                       - {1'b0, track_s2[DIFF_LOW_W-1:0]};
  assign diff_high_now = (DIFF_W - DIFF_LOW_W)'(coef_s3 >>> (DIFF_LOW_W - TRACK_FRAC))
                       - (DIFF_W - DIFF_LOW_W)'(track_s3 >>> DIFF_LOW_W)
                       - (DIFF_W - DIFF_LOW_W)'(diff_low_s3[DIFF_LOW_W]);

  hrs_est_mult_wide #(
      .SQUARE(1'b1)
  ) u_square (
      .clk         (clk),
      .rst_n       (rst_n),
      .mult_a      (coef_s2),
      .mult_b      (coef_s2),
      .mult_product(square_s5)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_s3    <= 1'b0;
      square_valid_s4    <= 1'b0;
      square_valid_s5    <= 1'b0;
      gate_valid_s3      <= 1'b0;
      gate_row_s3        <= '0;
      diff_low_s3        <= '0;
      coef_s3            <= '0;
      track_s3           <= '0;
      gate_valid_s4      <= 1'b0;
      gate_row_s4        <= '0;
      diff_s4            <= '0;
      track_s4           <= '0;
      gate_valid_s5      <= 1'b0;
      gate_row_s5        <= '0;
      magnitude_s5       <= '0;
      track_s5           <= '0;
      track_step_s5      <= '0;
      gate_valid_s6      <= 1'b0;
      gate_row_s6        <= '0;
      track_low_s6       <= '0;
      track_carry_s6     <= 1'b0;
      track_high_s6      <= '0;
      track_step_high_s6 <= '0;
      track_next_q       <= '0;
    end else begin
      square_valid_s3 <= in_order_s2;
      square_valid_s4 <= square_valid_s3;
      square_valid_s5 <= square_valid_s4;
      gate_valid_s3   <= in_order_s2 && coef_row_s2 != '0;
      if (in_order_s2 && coef_row_s2 != '0) begin
        gate_row_s3 <= coef_row_s2;
        diff_low_s3 <= diff_low_now;
        coef_s3     <= coef_s2;
        track_s3    <= track_s2;
      end
      gate_valid_s4 <= gate_valid_s3;
      if (gate_valid_s3) begin
        gate_row_s4 <= gate_row_s3;
        diff_s4     <= {diff_high_now, diff_low_s3[DIFF_LOW_W-1:0]};
        track_s4    <= track_s3;
      end
      // The tracking filter's next value is formed here, well ahead of the
      // profile update, which then only selects it. The update behind the
      // profile's 28-way select did not meet the clock, nor did the shift
      // and the add in one cycle. The step is taken modulo 2^48, because the
      // updated value always lies between the old one and the new
      // coefficient.
      gate_valid_s5 <= gate_valid_s4;
      if (gate_valid_s4) begin
        gate_row_s5   <= gate_row_s4;
        magnitude_s5  <= magnitude_s4;
        track_s5      <= track_s4;
        track_step_s5 <= TRACK_W'(diff_s4 >>> track_shift_q);
      end
      // The next value is added in two halves, the upper one with the carry
      // a cycle later
      gate_valid_s6 <= gate_valid_s5;
      if (gate_valid_s5) begin
        gate_row_s6        <= gate_row_s5;
        track_low_s6       <= track_low_sum[TRACK_HALF_W-1:0];
        track_carry_s6     <= track_low_sum[TRACK_HALF_W];
        track_high_s6      <= track_s5[TRACK_W-1:TRACK_HALF_W];
        track_step_high_s6 <= track_step_s5[TRACK_W-1:TRACK_HALF_W];
      end
      if (gate_valid_s6) begin
        track_next_q[gate_row_s6-3'd1] <= {
          track_high_s6 + track_step_high_s6 + (TRACK_W - TRACK_HALF_W)'(track_carry_s6),
          track_low_s6
        };
      end
    end
  end

  // |d| taken as d, or -d - 1 below zero
  assign magnitude_s4 = diff_s4[DIFF_W-1] ? ~diff_s4[DIFF_W-2:0] : diff_s4[DIFF_W-2:0];
  assign track_low_sum = {1'b0, track_s5[TRACK_HALF_W-1:0]}
                       + {1'b0, track_step_s5[TRACK_HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      distance_max_q <= '0;
    end else if (start) begin
      distance_max_q <= '0;
    end else if (gate_valid_s5 && magnitude_s5 > distance_max_q) begin
      distance_max_q <= magnitude_s5;
    end
  end

  // Sum of squares in two halves
  // The upper half takes the lower half's carry one cycle later, so the sum
  // is whole one cycle after the last square, well before the residual.
  logic [      SUM_HALF_W-1:0] sum_low_q;
  logic                        sum_carry_q;
  logic [SUM_W-SUM_HALF_W-1:0] sum_high_q;
  logic [                63:0] square_addend;
  logic [        SUM_HALF_W:0] sum_low_next;

  assign square_addend = square_valid_s5 ? $unsigned(square_s5) : '0;
  assign sum_low_next  = {1'b0, sum_low_q} + {1'b0, square_addend[SUM_HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low_q   <= '0;
      sum_carry_q <= 1'b0;
      sum_high_q  <= '0;
    end else if (start) begin
      sum_low_q   <= '0;
      sum_carry_q <= 1'b0;
      sum_high_q  <= '0;
    end else begin
      sum_low_q <= sum_low_next[SUM_HALF_W-1:0];
      sum_carry_q <= sum_low_next[SUM_HALF_W];
      sum_high_q  <= sum_high_q + (SUM_W - SUM_HALF_W)'(square_addend[63:SUM_HALF_W])
                   + (SUM_W - SUM_HALF_W)'(sum_carry_q);
    end
  end

  assign square_sum = {sum_high_q, sum_low_q};

  // ==========================================================================
  // Residual and decision
  // ==========================================================================

  logic signed [       SUM_W:0] residual_wide;
  logic        [RESIDUAL_W-1:0] residual_clamped;
  logic        [RESIDUAL_W-1:0] residual_q;
  logic        [          31:0] distance_q;

  // The sum of squares is whole from the second-to-last drain cycle on. The
  // difference is taken there for the lower half and in the last drain cycle
  // for the upper half with the borrow, and clamped in S_RESIDUAL.
  localparam int RES_HIGH_W = SUM_W - SUM_HALF_W + 1;

  logic        [     SUM_W-1:0] energy_wide;
  logic        [  SUM_HALF_W:0] residual_low_q;
  logic signed [RES_HIGH_W-1:0] residual_high_q;

  assign energy_wide   = SUM_W'(energy_q);
  assign residual_wide = {residual_high_q, residual_low_q[SUM_HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_low_q  <= '0;
      residual_high_q <= '0;
    end else if (state_q == S_DRAIN && drain_q == 3'd1) begin
      residual_low_q <= {1'b0, energy_wide[SUM_HALF_W-1:0]} - {1'b0, square_sum[SUM_HALF_W-1:0]};
    end else if (state_q == S_DRAIN && drain_q == '0) begin
      residual_high_q <= {1'b0, energy_wide[SUM_W-1:SUM_HALF_W]}
                       - {1'b0, square_sum[SUM_W-1:SUM_HALF_W]}
                       - RES_HIGH_W'(residual_low_q[SUM_HALF_W]);
    end
  end

  always_comb begin
    if (residual_wide < 0) begin
      residual_clamped = '0;
    end else if (residual_wide > (SUM_W + 1)'(33'h0_FFFF_FFFF)) begin
      residual_clamped = '1;
    end else begin
      residual_clamped = residual_wide[RESIDUAL_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_q <= '0;
      distance_q <= '0;
    end else if (start) begin
      residual_q <= '0;
      distance_q <= '0;
    end else if (state_q == S_RESIDUAL) begin
      residual_q <= residual_clamped;
      distance_q <= distance_max_q[DIFF_W-2:TRACK_FRAC];
    end
  end

  // ==========================================================================
  // Residual RMS, floor(sqrt(floor(residual / S)))
  // ==========================================================================

  // Restoring division, one quotient bit a cycle. The dividend shifts out of
  // the top of work_q while the quotient shifts in at the bottom.
  logic [RESIDUAL_W-1:0] work_q;
  logic [ PARTIAL_W-1:0] partial_q;
  logic [     RMS_W-1:0] root_q;
  logic [    SAMPLE_W:0] divide_shifted;
  logic [    SAMPLE_W:0] divide_trial;
  logic                  divide_fits;

  assign divide_shifted = {partial_q[SAMPLE_W-1:0], work_q[RESIDUAL_W-1]};
  assign divide_trial   = divide_shifted - {1'b0, queue_samples_q};
  assign divide_fits    = divide_shifted >= {1'b0, queue_samples_q};

  // Restoring square root, one root bit a cycle from two radicand bits
  logic [ROOT_REM_W-1:0] root_shifted;
  logic [ROOT_REM_W-1:0] root_trial;
  logic                  root_fits;

  assign root_shifted = {partial_q, work_q[RESIDUAL_W-1-:2]};
  assign root_trial   = ROOT_REM_W'({root_q, 2'b01});
  assign root_fits    = root_shifted >= root_trial;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q    <= '0;
      partial_q <= '0;
      root_q    <= '0;
    end else begin
      if (start) begin
        root_q <= '0;
      end
      unique case (state_q)
        S_RESIDUAL: begin
          work_q    <= residual_clamped;
          partial_q <= '0;
        end
        S_DIVIDE: begin
          work_q    <= {work_q[RESIDUAL_W-2:0], divide_fits};
          partial_q <= PARTIAL_W'(divide_fits ? divide_trial : divide_shifted);
          if (step_q == '0) begin
            partial_q <= '0;
            root_q    <= '0;
          end
        end
        S_ROOT: begin
          work_q    <= {work_q[RESIDUAL_W-3:0], 2'b00};
          partial_q <= PARTIAL_W'(root_fits ? root_shifted - root_trial : root_shifted);
          root_q    <= {root_q[RMS_W-2:0], root_fits};
        end
        default: ;
      endcase
    end
  end


  assign judge_gate = has_fit_w && !stale_w;

  always_comb begin
    judge_causes = close_causes_q;
    judge_causes[REJ_JUMPS] = jumps_q > jump_limit_q;
    judge_causes[REJ_RESIDUAL] = fitted_q && residual_q > residual_limit_q;
    judge_causes[REJ_GATE] = fitted_q && judge_gate && distance_q > gate_limit_q;
    judge_accept = judge_causes == '0;
    judge_hold = judge_accept ? '0 : hold_w == HOLD_MAX ? hold_w : hold_w + 16'd1;
    judge_stale = !judge_accept && has_fit_w && (stale_w || judge_hold >= hold_limit_q);
    if (judge_accept) begin
      judge_decision = FIT_ACCEPTED;
    end else if (!has_fit_w) begin
      judge_decision = FIT_SEED;
    end else if (judge_stale) begin
      judge_decision = FIT_STALE;
    end else begin
      judge_decision = FIT_HELD;
    end
  end

  // ==========================================================================
  // Fit identity
  // ==========================================================================

  // Accepted fits are numbered over all profiles, wrapping past 0
  logic [  FIT_ID_W-1:0]               fit_count_q;
  logic [N_PROFILES-1:0][FIT_ID_W-1:0] good_id_q;
  logic [  FIT_ID_W-1:0]               fit_id_next;
  logic [  FIT_ID_W-1:0]               judge_fit_id;

  assign fit_id_next = fit_count_q == FIT_ID_LAST ? FIT_ID_W'(1) : fit_count_q + 1'b1;

  always_comb begin
    unique case (judge_decision)
      FIT_ACCEPTED:        judge_fit_id = fit_id_next;
      FIT_HELD, FIT_STALE: judge_fit_id = good_id_q[profile_q];
      default:             judge_fit_id = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_count_q <= '0;
      good_id_q   <= '0;
    end else if (state_q == S_JUDGE && judge_accept) begin
      fit_count_q          <= fit_id_next;
      good_id_q[profile_q] <= fit_id_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_fit_q   <= '0;
      reseed_q    <= 1'b0;
      new_stale_q <= 1'b0;
      reject_q    <= 1'b0;
      accept_q    <= 1'b0;
    end else if (state_q == S_JUDGE) begin
      est_fit_q.decision     <= judge_decision;
      est_fit_q.fit_id       <= judge_fit_id;
      est_fit_q.reject_cause <= judge_causes;
      est_fit_q.residual     <= residual_q;
      est_fit_q.rms          <= root_q;
      est_fit_q.hold_count   <= judge_hold;
      est_fit_q.jumps        <= jumps_q;
      reseed_q               <= !judge_gate;
      new_stale_q            <= judge_stale && !stale_w;
      reject_q               <= !judge_accept;
      accept_q               <= judge_accept;
    end
  end

  // ==========================================================================
  // Profile update
  // ==========================================================================

  logic signed [COEF_W-1:0] track_coef;

  assign track_coef = coef_q[track_index_q+3'd1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_fit_q     <= '0;
      stale_q       <= '0;
      hold_q        <= '0;
      tag_samples_q <= '0;
      tag_order_q   <= '0;
      tag_bank_q    <= '0;
    end else if (state_q == S_JUDGE) begin
      has_fit_q[profile_q]     <= has_fit_w || judge_accept;
      stale_q[profile_q]       <= judge_stale;
      hold_q[profile_q]        <= judge_hold;
      tag_samples_q[profile_q] <= queue_samples_q;
      tag_order_q[profile_q]   <= order_q;
      tag_bank_q[profile_q]    <= basis_bank_q;
    end
  end

  // S of the chirp, kept for the tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_samples_q <= '0;
    end else if (start) begin
      queue_samples_q <= queue_dec_samples;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= '0;
      good_q  <= '0;
    end else if (state_q == S_UPDATE) begin
      good_q[profile_q][track_index_q] <= track_coef;
      if (reseed_q) begin
        track_q[profile_q][track_index_q] <= TRACK_W'(track_coef) <<< TRACK_FRAC;
      end else begin
        track_q[profile_q][track_index_q] <= track_next_q[track_index_q];
      end
    end
  end

  // ==========================================================================
  // Coefficients E
  // ==========================================================================

  assign dec_coef_start   = state_q == S_COEF && est_fit_q.decision != FIT_SEED;
  assign dec_coef_order   = order_q;
  assign dec_coef_bank    = basis_bank_q;
  assign dec_coef_scale   = phase_scale_q;
  assign dec_coef_applied = good_q[profile_q];

  hrs_coef_t coef_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_result_q <= '0;
    end else if (state_q == S_WAIT && coef_dec_done) begin
      coef_result_q <= coef_dec_value;
    end
  end

  // ==========================================================================
  // Chirps without a basis
  // ==========================================================================

  // Such a chirp is decided SEED with NO_BASIS alone and applies its seed.
  // Only chirps with a chirp-buffer entry wait here for the output port,
  // so the queue holds at most one per entry.
  localparam int UNFITTED_COUNT_W = $clog2(CBUF_ENTRIES + 1);

  hrs_fit_status_t                        no_basis_fit;
  logic                                   unfitted_push;
  logic                                   unfitted_send;
  logic                                   unfitted_empty;
  logic            [    CBUF_ENTRY_W-1:0] unfitted_entry;
  // Watched by the FIFO checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   unfitted_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   unused_unfitted_almost_full;
  logic            [UNFITTED_COUNT_W-1:0] unused_unfitted_count;

  always_comb begin
    no_basis_fit                            = '0;
    no_basis_fit.decision                   = FIT_SEED;
    no_basis_fit.reject_cause[REJ_NO_BASIS] = 1'b1;
  end

  assign unfitted_push = triage_dec_unfitted;

  hrs_fifo #(
      .DEPTH(CBUF_ENTRIES),
      .WIDTH(CBUF_ENTRY_W)
  ) u_unfitted_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (unfitted_push),
      .fifo_push_data  (triage_dec_entry),
      .fifo_full       (unfitted_full),
      .fifo_almost_full(unused_unfitted_almost_full),
      .fifo_pop        (unfitted_send),
      .fifo_pop_data   (unfitted_entry),
      .fifo_empty      (unfitted_empty),
      .fifo_count      (unused_unfitted_count)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  hrs_err_rec_t reject_record;
  hrs_err_rec_t stale_record;

  always_comb begin
    reject_record        = '0;
    reject_record.code   = ERR_FIT_REJECT;
    reject_record.frame  = frame_q;
    reject_record.chirp  = chirp_q;
    reject_record.source = CHANNEL_W'(profile_q);
    reject_record.detail = 32'(est_fit_q.reject_cause);
    stale_record         = reject_record;
    stale_record.code    = ERR_STALE;
    stale_record.detail  = 32'(est_fit_q.hold_count);
  end

  // The sequencer has the port first, and a chirp without a basis takes
  // any other cycle.
  logic seq_send;
  logic seq_seed;

  assign seq_send            = state_q == S_SEND;
  assign seq_seed            = est_fit_q.decision == FIT_SEED;
  assign unfitted_send       = !unfitted_empty && !seq_send;

  assign dec_seed_entry      = seq_send ? entry_q : unfitted_entry;
  assign est_cbuf_fit_valid  = seq_send || unfitted_send;
  assign est_cbuf_fit_entry  = dec_seed_entry;
  assign est_cbuf_fit        = seq_send ? est_fit_q : no_basis_fit;
  assign est_cbuf_coef       = seq_send && !seq_seed ? coef_result_q : seed_dec_coef;
  assign dec_err_valid       = (state_q == S_SEND && reject_q) || state_q == S_STALE;
  assign dec_err             = state_q == S_STALE ? stale_record : reject_record;
  assign dec_fit_reject      = state_q == S_SEND && reject_q;
  assign dec_fit_accept      = state_q == S_SEND && accept_q;
  assign dec_irq_stale       = state_q == S_SEND && new_stale_q;
  assign dec_done            = state_q == S_SEND;
  assign dec_done_basis_bank = basis_bank_q;

endmodule

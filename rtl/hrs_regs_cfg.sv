// ----------------------------------------------------------------------------
// hrs_regs_cfg.sv : shadow and active configuration registers
// ----------------------------------------------------------------------------

module hrs_regs_cfg
  import hrs_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int LOG2_NMAX  = 11
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             cfg_write,
    input  logic            [APB_ADDR_W-1:0]                 cfg_addr,
    input  logic            [APB_DATA_W-1:0]                 cfg_wdata,
    output logic                                             cfg_hit,
    output logic                                             cfg_refuse,
    output logic            [APB_DATA_W-1:0]                 cfg_rdata,
    input  logic                                             timing_frame_start,
    output hrs_timing_cfg_t                                  regs_timing_cfg,
    output hrs_profile_t    [N_PROFILES-1:0]                 regs_profiles,
    output hrs_coef_t       [N_PROFILES-1:0]                 regs_seeds,
    output hrs_cond_cfg_t   [           1:0][N_COND_CFG-1:0] regs_cond_cfg,
    output logic                                             regs_cond_parity
);

  // ==========================================================================
  // Reset values
  // ==========================================================================

  localparam logic [31:0] TIMING0_RESET = 32'h0010_1000;
  localparam logic [31:0] TIMING1_RESET = 32'h0001_0000;
  localparam logic [31:0] TIMING2_RESET = 32'h7FFF_0020;
  localparam logic signed [W_COEF-1:0] UNITY = W_COEF'(32'h0001_0000);

  localparam hrs_timing_cfg_t TIMING_RESET = '{
      late_window: TIMING0_RESET[15:0],
      skew_window: TIMING0_RESET[31:16],
      close_timeout: TIMING1_RESET[23:0],
      close_guard: TIMING2_RESET[7:0],
      clip_level: TIMING2_RESET[30:16]
  };

  localparam hrs_profile_t PROFILE_RESET = '{
      samples: SAMPLE_W'(1024),
      log2n: LOG2N_W'(10),
      order: 3'd3,
      basis_bank: 1'b0,
      window_bank: 1'b0,
      bin_first: '0,
      bin_count: SAMPLE_W'(1024),
      ref_step: '0,
      curvature: '0,
      mit: '{
          enable: 1'b0,
          mode: MIT_TAPER,
          anchor: 2'd0,
          threshold: 8'h40,
          level_seed: 16'h0040
      },
      jump_limit: 16'h0040,
      hold_limit: 16'h0010,
      residual_limit: 32'hFFFF_FFFF,
      gate_limit: 32'hFFFF_FFFF,
      track_shift: 4'd2,
      plaus_limit: 8'd4,
      phase_scale: '0
  };

  localparam hrs_cond_cfg_t COND_RESET = '{
      a: UNITY,
      b: '0,
      c: '0,
      d: UNITY,
      gr: UNITY,
      gi: '0,
      dc_shift: '0
  };

  // ==========================================================================
  // Register offsets
  // ==========================================================================

  localparam int TIMING0 = 'h020;
  localparam int TIMING1 = 'h024;
  localparam int TIMING2 = 'h028;

  typedef enum logic [3:0] {
    PROF_SIZE      = 4'h0,
    PROF_BINS      = 4'h1,
    PROF_REF_STEP  = 4'h2,
    PROF_CURVATURE = 4'h3,
    PROF_MIT       = 4'h4,
    PROF_MIT_SEED  = 4'h5,
    PROF_FIT0      = 4'h6,
    PROF_FIT1      = 4'h7,
    PROF_FIT2      = 4'h8,
    PROF_FIT3      = 4'h9,
    PROF_SCALE     = 4'hA
  } profile_reg_e;

  typedef enum logic [2:0] {
    COND_IQ_A    = 3'd0,
    COND_IQ_B    = 3'd1,
    COND_IQ_C    = 3'd2,
    COND_IQ_D    = 3'd3,
    COND_GAIN_RE = 3'd4,
    COND_GAIN_IM = 3'd5,
    COND_DC      = 3'd6
  } cond_reg_e;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  logic                         word_aligned;
  logic                         timing_sel;
  logic                         profile_sel;
  logic                         seed_sel;
  logic                         cond_sel;
  logic                         cond_ref_sel;
  logic         [PROFILE_W-1:0] profile_index;
  profile_reg_e                 profile_reg;
  logic         [          3:0] seed_index;
  logic                         seed_high;
  logic         [CHANNEL_W-1:0] cond_channel;
  cond_reg_e                    cond_reg;
  logic         [          4:0] cond_index;

  assign word_aligned  = cfg_addr[1:0] == 2'b00;
  assign profile_index = cfg_addr[7:6];
  assign profile_reg   = profile_reg_e'(cfg_addr[5:2]);
  assign seed_index    = cfg_addr[6:3];
  assign seed_high     = cfg_addr[2];
  assign cond_channel  = cfg_addr[8:5];
  assign cond_reg      = cond_reg_e'(cfg_addr[4:2]);

  always_comb begin
    timing_sel = word_aligned && (cfg_addr == APB_ADDR_W'(TIMING0) ||
        cfg_addr == APB_ADDR_W'(TIMING1) || cfg_addr == APB_ADDR_W'(TIMING2));
    profile_sel = word_aligned && cfg_addr[11:8] == 4'h1 && cfg_addr[5:2] <= 4'hA;
    seed_sel = word_aligned && cfg_addr[11:9] == 3'b001 && cfg_addr[6:3] < 4'(N_FD);
    cond_sel = word_aligned && cfg_addr[11:9] == 3'b010 && cfg_addr[4:2] <= 3'd6 &&
        32'(cond_channel) < N_CHANNELS;
    cond_ref_sel = word_aligned && cfg_addr[11:5] == 7'h30 &&
        (cfg_addr[4:2] <= 3'd3 || cfg_addr[4:2] == 3'd6);
    cond_index = cond_ref_sel ? 5'(COND_REF_CFG) : 5'(cond_channel);
    cfg_hit = timing_sel || profile_sel || seed_sel || cond_sel || cond_ref_sel;
  end

  // Refused profile writes: sizes out of range, or a bin span left empty
  hrs_profile_t [N_PROFILES-1:0] profile_shadow_q;
  logic         [   INDEX_W-1:0] addressed_bin_first;
  logic         [   LOG2N_W-1:0] addressed_log2n;
  logic         [   LOG2N_W-1:0] size_log2n;
  logic         [  SAMPLE_W-1:0] size_samples;
  logic         [           2:0] size_order;
  logic                          size_valid;
  logic         [   INDEX_W-1:0] bins_first;
  logic         [  SAMPLE_W-1:0] bins_count;
  logic                          bins_valid;

  assign addressed_bin_first = profile_shadow_q[profile_index].bin_first;
  assign addressed_log2n     = profile_shadow_q[profile_index].log2n;
  assign size_samples        = cfg_wdata[11:0];
  assign size_log2n          = cfg_wdata[15:12];
  assign size_order          = cfg_wdata[18:16];
  assign bins_first          = cfg_wdata[10:0];
  assign bins_count          = {cfg_wdata[27:18], 2'b00};

  always_comb begin
    size_valid = size_log2n >= LOG2N_W'(MIN_LOG2N) && size_log2n <= LOG2N_W'(LOG2_NMAX) &&
        size_samples != '0 && 32'(size_samples) <= (32'd1 << size_log2n) && size_order != '0 &&
        32'(addressed_bin_first) < (32'd1 << size_log2n);
    bins_valid = bins_count != '0 && 32'(bins_first) < (32'd1 << addressed_log2n);
    cfg_refuse = profile_sel && ((profile_reg == PROF_SIZE && !size_valid) ||
                                 (profile_reg == PROF_BINS && !bins_valid));
  end

  // ==========================================================================
  // Timing registers
  // ==========================================================================

  hrs_timing_cfg_t timing_shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_shadow_q <= TIMING_RESET;
    end else if (cfg_write && timing_sel) begin
      unique case (cfg_addr[3:2])
        2'b00: begin
          timing_shadow_q.late_window <= cfg_wdata[15:0];
          timing_shadow_q.skew_window <= cfg_wdata[31:16];
        end
        2'b01: timing_shadow_q.close_timeout <= cfg_wdata[23:0];
        default: begin
          timing_shadow_q.close_guard <= cfg_wdata[7:0];
          timing_shadow_q.clip_level  <= cfg_wdata[30:16];
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_timing_cfg <= TIMING_RESET;
    end else if (timing_frame_start) begin
      regs_timing_cfg <= timing_shadow_q;
    end
  end

  // ==========================================================================
  // Profiles
  // ==========================================================================

  for (genvar p = 0; p < N_PROFILES; p++) begin : g_profile
    logic profile_write;

    assign profile_write = cfg_write && profile_sel && profile_index == PROFILE_W'(p) &&
        !cfg_refuse;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        profile_shadow_q[p] <= PROFILE_RESET;
      end else if (profile_write) begin
        unique case (profile_reg)
          PROF_SIZE: begin
            profile_shadow_q[p].samples     <= size_samples;
            profile_shadow_q[p].log2n       <= size_log2n;
            profile_shadow_q[p].order       <= size_order;
            profile_shadow_q[p].basis_bank  <= cfg_wdata[20];
            profile_shadow_q[p].window_bank <= cfg_wdata[21];
          end
          PROF_BINS: begin
            profile_shadow_q[p].bin_first <= cfg_wdata[10:0];
            profile_shadow_q[p].bin_count <= {cfg_wdata[27:18], 2'b00};
          end
          PROF_REF_STEP:  profile_shadow_q[p].ref_step <= cfg_wdata;
          PROF_CURVATURE: profile_shadow_q[p].curvature <= cfg_wdata;
          PROF_MIT: begin
            profile_shadow_q[p].mit.enable    <= cfg_wdata[0];
            profile_shadow_q[p].mit.mode      <= hrs_mit_mode_e'(cfg_wdata[1]);
            profile_shadow_q[p].mit.anchor    <= cfg_wdata[3:2];
            profile_shadow_q[p].mit.threshold <= cfg_wdata[15:8];
          end
          PROF_MIT_SEED:  profile_shadow_q[p].mit.level_seed <= cfg_wdata[15:0];
          PROF_FIT0: begin
            profile_shadow_q[p].jump_limit <= cfg_wdata[15:0];
            profile_shadow_q[p].hold_limit <= cfg_wdata[31:16];
          end
          PROF_FIT1:      profile_shadow_q[p].residual_limit <= cfg_wdata;
          PROF_FIT2:      profile_shadow_q[p].gate_limit <= cfg_wdata;
          PROF_FIT3: begin
            profile_shadow_q[p].track_shift <= cfg_wdata[3:0];
            profile_shadow_q[p].plaus_limit <= cfg_wdata[15:8];
          end
          default:        profile_shadow_q[p].phase_scale <= cfg_wdata;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_profiles[p] <= PROFILE_RESET;
      end else if (timing_frame_start) begin
        regs_profiles[p] <= profile_shadow_q[p];
      end
    end
  end

  // ==========================================================================
  // Seed coefficients
  // ==========================================================================

  hrs_coef_t [N_PROFILES-1:0] seed_shadow_q;

  for (genvar p = 0; p < N_PROFILES; p++) begin : g_seed
    for (genvar j = 0; j < N_FD; j++) begin : g_coef
      logic seed_write;

      assign seed_write = cfg_write && seed_sel && cfg_addr[8:7] == PROFILE_W'(p) &&
          seed_index == 4'(j);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seed_shadow_q[p][j] <= '0;
        end else if (seed_write && !seed_high) begin
          seed_shadow_q[p][j][31:0] <= cfg_wdata;
        end else if (seed_write && seed_high) begin
          seed_shadow_q[p][j][W_FD-1:32] <= cfg_wdata[W_FD-33:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_seeds[p] <= '0;
      end else if (timing_frame_start) begin
        regs_seeds[p] <= seed_shadow_q[p];
      end
    end
  end

  // ==========================================================================
  // Conditioner coefficients
  // ==========================================================================

  // The shadow goes into the set that the next frame's parity selects, so
  // beats of the running frame keep their own set until the pulse.
  hrs_cond_cfg_t [N_COND_CFG-1:0] cond_shadow_q;

  for (genvar c = 0; c < N_COND_CFG; c++) begin : g_cond
    if (c < N_CHANNELS || c == COND_REF_CFG) begin : g_mapped
      logic cond_write;

      assign cond_write = cfg_write && (cond_sel || cond_ref_sel) && cond_index == 5'(c);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cond_shadow_q[c] <= COND_RESET;
        end else if (cond_write) begin
          unique case (cond_reg)
            COND_IQ_A:    cond_shadow_q[c].a <= cfg_wdata[W_COEF-1:0];
            COND_IQ_B:    cond_shadow_q[c].b <= cfg_wdata[W_COEF-1:0];
            COND_IQ_C:    cond_shadow_q[c].c <= cfg_wdata[W_COEF-1:0];
            COND_IQ_D:    cond_shadow_q[c].d <= cfg_wdata[W_COEF-1:0];
            COND_GAIN_RE: cond_shadow_q[c].gr <= cfg_wdata[W_COEF-1:0];
            COND_GAIN_IM: cond_shadow_q[c].gi <= cfg_wdata[W_COEF-1:0];
            default:      cond_shadow_q[c].dc_shift <= cfg_wdata[3:0];
          endcase
        end
      end

      for (genvar s = 0; s < 2; s++) begin : g_set
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            regs_cond_cfg[s][c] <= COND_RESET;
          end else if (timing_frame_start && regs_cond_parity != 1'(s)) begin
            regs_cond_cfg[s][c] <= cond_shadow_q[c];
          end
        end
      end
    end else begin : g_unused
      assign cond_shadow_q[c]    = COND_RESET;
      assign regs_cond_cfg[0][c] = COND_RESET;
      assign regs_cond_cfg[1][c] = COND_RESET;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cond_parity <= 1'b0;
    end else if (timing_frame_start) begin
      regs_cond_parity <= ~regs_cond_parity;
    end
  end

  // ==========================================================================
  // Read back
  // ==========================================================================

  hrs_profile_t profile_read;
  logic [W_FD-1:0] seed_read;
  hrs_cond_cfg_t cond_read;

  assign profile_read = profile_shadow_q[profile_index];
  assign seed_read    = seed_shadow_q[cfg_addr[8:7]][seed_index];
  assign cond_read    = cond_shadow_q[cond_index];

  always_comb begin
    cfg_rdata = '0;
    if (timing_sel) begin
      unique case (cfg_addr[3:2])
        2'b00: cfg_rdata = {timing_shadow_q.skew_window, timing_shadow_q.late_window};
        2'b01: cfg_rdata = {8'h00, timing_shadow_q.close_timeout};
        default: cfg_rdata = {1'b0, timing_shadow_q.clip_level, 8'h00, timing_shadow_q.close_guard};
      endcase
    end else if (profile_sel) begin
      unique case (profile_reg)
        PROF_SIZE:
        cfg_rdata = {
          10'h000,
          profile_read.window_bank,
          profile_read.basis_bank,
          1'b0,
          profile_read.order,
          profile_read.log2n,
          profile_read.samples
        };
        PROF_BINS: cfg_rdata = {4'h0, profile_read.bin_count, 5'h00, profile_read.bin_first};
        PROF_REF_STEP: cfg_rdata = profile_read.ref_step;
        PROF_CURVATURE: cfg_rdata = profile_read.curvature;
        PROF_MIT:
        cfg_rdata = {
          16'h0000,
          profile_read.mit.threshold,
          4'h0,
          profile_read.mit.anchor,
          profile_read.mit.mode,
          profile_read.mit.enable
        };
        PROF_MIT_SEED: cfg_rdata = {16'h0000, profile_read.mit.level_seed};
        PROF_FIT0: cfg_rdata = {profile_read.hold_limit, profile_read.jump_limit};
        PROF_FIT1: cfg_rdata = profile_read.residual_limit;
        PROF_FIT2: cfg_rdata = profile_read.gate_limit;
        PROF_FIT3: cfg_rdata = {16'h0000, profile_read.plaus_limit, 4'h0, profile_read.track_shift};
        default: cfg_rdata = profile_read.phase_scale;
      endcase
    end else if (seed_sel) begin
      cfg_rdata = seed_high ? 32'(signed'(seed_read[W_FD-1:32])) : seed_read[31:0];
    end else if (cond_sel || cond_ref_sel) begin
      unique case (cond_reg)
        COND_IQ_A:    cfg_rdata = 32'({cond_read.a});
        COND_IQ_B:    cfg_rdata = 32'({cond_read.b});
        COND_IQ_C:    cfg_rdata = 32'({cond_read.c});
        COND_IQ_D:    cfg_rdata = 32'({cond_read.d});
        COND_GAIN_RE: cfg_rdata = 32'({cond_read.gr});
        COND_GAIN_IM: cfg_rdata = 32'({cond_read.gi});
        default:      cfg_rdata = 32'(cond_read.dc_shift);
      endcase
    end
  end

endmodule

// ----------------------------------------------------------------------------
// hrs_pkg.sv : shared constants, records and codes
// ----------------------------------------------------------------------------

package hrs_pkg;

  // ==========================================================================
  // Build limits
  // ==========================================================================

  // Records are sized for the large build; the small build leaves the upper
  // channels and streams at zero.
  localparam int MAX_CHANNELS = 16;
  localparam int MAX_STREAMS = 4;
  localparam int MAX_LANES = 2;
  localparam int MAX_LOG2N = 11;
  localparam int MIN_LOG2N = 8;
  localparam int N_PROFILES = 4;
  localparam int N_SLOTS = 4;
  localparam int CBUF_ENTRIES = 4;
  localparam int LANES_PER_BEAT = 5;
  localparam int REF_LANE = 4;

  localparam int CHANNEL_W = $clog2(MAX_CHANNELS);
  localparam int STREAM_W = $clog2(MAX_STREAMS);
  localparam int PROFILE_W = $clog2(N_PROFILES);
  localparam int SLOT_W = $clog2(N_SLOTS);
  localparam int CBUF_ENTRY_W = $clog2(CBUF_ENTRIES);
  localparam int FIT_ID_W = 16;
  localparam int REJ_W = 9;
  localparam int LOG2N_W = 4;
  localparam int SAMPLE_W = MAX_LOG2N + 1;
  localparam int INDEX_W = MAX_LOG2N;

  // ==========================================================================
  // Numeric widths
  // ==========================================================================

  localparam int W_IN = 16;
  localparam int W_COND = 18;
  localparam int W_MANT = 20;
  localparam int W_BE = 22;
  localparam int W_TRIG = 18;
  localparam int W_PHASE = 20;
  localparam int W_FD = 48;
  localparam int N_FD = 9;
  localparam int W_WIN = 29;
  localparam int W_WCOEF = 18;
  localparam int W_OUT = 32;
  localparam int W_PEAK = 6;
  localparam int W_EXP = 8;
  localparam int W_COEF = 18;
  localparam int W_DC = 34;
  localparam int W_CURV = 32;

  // Phase synthesizer binary points, one per difference order
  localparam int FD_FRAC[N_FD] = '{40, 40, 36, 31, 27, 24, 21, 19, 18};

  // ==========================================================================
  // Bus widths
  // ==========================================================================

  localparam int AXIS_DATA_W = 32 * LANES_PER_BEAT;
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // ==========================================================================
  // Samples
  // ==========================================================================

  typedef struct packed {
    logic signed [W_IN-1:0] q;
    logic signed [W_IN-1:0] i;
  } hrs_raw_sample_t;

  typedef struct packed {
    logic signed [W_COND-1:0] q;
    logic signed [W_COND-1:0] i;
  } hrs_cond_sample_t;

  // Chirp-buffer word
  typedef struct packed {
    logic clip;
    logic signed [W_COND-1:0] q;
    logic signed [W_COND-1:0] i;
  } hrs_cbuf_word_t;

  typedef struct packed {
    logic signed [W_BE-1:0] q;
    logic signed [W_BE-1:0] i;
  } hrs_be_sample_t;

  typedef struct packed {
    logic signed [W_WIN-1:0] q;
    logic signed [W_WIN-1:0] i;
  } hrs_win_sample_t;

  typedef struct packed {
    logic signed [W_OUT-1:0] q;
    logic signed [W_OUT-1:0] i;
  } hrs_out_sample_t;

  typedef struct packed {
    logic signed [W_TRIG-1:0] s;
    logic signed [W_TRIG-1:0] c;
  } hrs_trig_t;

  // ==========================================================================
  // Phase coefficients E (initial forward differences)
  // ==========================================================================

  typedef logic signed [N_FD-1:0][W_FD-1:0] hrs_coef_t;

  // ==========================================================================
  // Chirp record, captured at open
  // ==========================================================================

  typedef enum logic [0:0] {
    MIT_TAPER  = 1'b0,
    MIT_INTERP = 1'b1
  } hrs_mit_mode_e;

  typedef struct packed {
    logic          enable;
    hrs_mit_mode_e mode;
    logic [1:0]    anchor;      // end-point length, 8 >> anchor
    logic [7:0]    threshold;   // factor, 4 fractional bits
    logic [15:0]   level_seed;
  } hrs_mit_cfg_t;

  typedef struct packed {
    logic [31:0]              frame;        // frame number since reset
    logic [15:0]              chirp;        // chirp number within the frame
    logic [PROFILE_W-1:0]     profile;
    logic [SAMPLE_W-1:0]      samples;      // S, 1 to 2^LOG2N
    logic [LOG2N_W-1:0]       log2n;        // 8 to LOG2_NMAX
    logic [2:0]               order;        // fit order K, 1 to 7
    logic                     basis_bank;
    logic                     window_bank;
    logic [INDEX_W-1:0]       bin_first;
    logic [SAMPLE_W-1:0]      bin_count;    // multiple of four
    logic signed [31:0]       ref_step;     // REF_PHASE_STEP, 2^-32 turns
    logic signed [W_CURV-1:0] curvature;    // DESKEW_CURVATURE, 2^-16 turns
    hrs_mit_cfg_t             mit;
  } hrs_chirp_rec_t;

  // ==========================================================================
  // Chirp status, final at close
  // ==========================================================================

  typedef struct packed {
    logic [MAX_STREAMS-1:0]  short_flag;
    logic [MAX_STREAMS-1:0]  long_flag;
    logic                    misaligned;
    logic                    late;
    logic                    timeout;
    logic                    ref_clip;
    logic [MAX_CHANNELS-1:0] clip;
  } hrs_chirp_flags_t;

  typedef enum logic [1:0] {
    FIT_SEED     = 2'd0,  // no accepted fit yet, seed applied
    FIT_ACCEPTED = 2'd1,
    FIT_HELD     = 2'd2,  // rejected, last good applied
    FIT_STALE    = 2'd3   // rejected, hold limit reached
  } hrs_fit_e;

  typedef struct packed {
    hrs_fit_e            decision;
    logic [FIT_ID_W-1:0] fit_id;        // 0 for seed coefficients
    logic [REJ_W-1:0]    reject_cause;  // one bit per hrs_reject_e
    logic [31:0]         residual;      // energy, 2^-32 turns^2
    logic [15:0]         rms;           // residual RMS, 2^-16 turns
    logic [15:0]         hold_count;
    logic [15:0]         jumps;         // implausible reference samples
  } hrs_fit_status_t;

  typedef enum int unsigned {
    REJ_SHORT      = 0,
    REJ_LONG       = 1,
    REJ_CLIP       = 2,
    REJ_JUMPS      = 3,
    REJ_RESIDUAL   = 4,
    REJ_GATE       = 5,
    REJ_MISALIGNED = 6,
    REJ_NO_BASIS   = 7,
    REJ_BUSY       = 8
  } hrs_reject_e;

  // One chirp slot of the back end: record, fit and coefficients
  typedef struct packed {
    hrs_chirp_rec_t          rec;
    hrs_chirp_flags_t        flags;
    hrs_fit_status_t         fit;
    logic signed [W_EXP-1:0] exp_chirp;
    hrs_coef_t               coef;
  } hrs_slot_t;

  // ==========================================================================
  // Back-end block sideband, constant over a block
  // ==========================================================================

  typedef struct packed {
    logic                    first;       // sample 0 of the block
    logic                    last;        // sample N-1 of the block
    logic                    chirp_last;  // last channel group of the chirp
    logic [SLOT_W-1:0]       slot;
    logic [FIT_ID_W-1:0]     fit_id;      // fit of the slot's coefficients
    logic [CHANNEL_W-1:0]    group;       // channels group*P to group*P+P-1
    logic [LOG2N_W-1:0]      log2n;
    logic signed [W_EXP-1:0] exponent;    // block exponent
  } hrs_block_sb_t;

  // ==========================================================================
  // Output DMA
  // ==========================================================================

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [31:0]           chirp_stride;
    logic [31:0]           channel_stride;
    logic [15:0]           chirp_count;
    logic                  irq_enable;
  } hrs_desc_t;

  typedef struct packed {
    logic [31:0] frame;
    logic [15:0] written;
    logic [15:0] dropped;  // opened below COUNT, not written
    logic [15:0] missing;  // COUNT less opened below COUNT
    logic [15:0] errors;   // write responses other than OKAY
  } hrs_completion_t;

  // Frame end, from chirp timing to the output DMA
  typedef struct packed {
    logic [31:0] frame;
    logic [15:0] opened;   // chirps opened below COUNT
    logic [15:0] dropped;  // of those, dropped at open
  } hrs_frame_end_t;

  // ==========================================================================
  // Error log
  // ==========================================================================

  typedef enum logic [3:0] {
    ERR_NONE       = 4'h0,
    ERR_SHORT      = 4'h1,
    ERR_LONG       = 4'h2,
    ERR_MISALIGNED = 4'h3,
    ERR_LATE       = 4'h4,
    ERR_STRAY      = 4'h5,
    ERR_CLIP       = 4'h6,
    ERR_DROPPED    = 4'h7,
    ERR_NO_DESC    = 4'h8,
    ERR_OVER_COUNT = 4'h9,
    ERR_TIMEOUT    = 4'hA,
    ERR_BRESP      = 4'hB,
    ERR_FIT_REJECT = 4'hC,
    ERR_STALE      = 4'hD,
    ERR_INPUT_WAIT = 4'hE,
    ERR_CPL_OVF    = 4'hF
  } hrs_err_code_e;

  typedef struct packed {
    hrs_err_code_e        code;
    logic [11:0]          frame;   // low bits of the frame number
    logic [11:0]          chirp;
    logic [CHANNEL_W-1:0] source;  // channel or stream
    logic [31:0]          detail;
  } hrs_err_rec_t;

  // ==========================================================================
  // Interrupt status bits
  // ==========================================================================

  typedef enum int unsigned {
    IRQ_FRAME_DONE = 0,
    IRQ_ERROR      = 1,
    IRQ_LOG_OVF    = 2,
    IRQ_BRESP      = 3,
    IRQ_STALE      = 4,
    IRQ_DROPPED    = 5,
    IRQ_DESC_EMPTY = 6
  } hrs_irq_e;

  localparam int N_IRQ = 7;

  // ==========================================================================
  // Active configuration, from the registers
  // ==========================================================================

  typedef struct packed {
    logic [15:0] late_window;
    logic [15:0] skew_window;
    logic [23:0] close_timeout;
    logic [7:0]  close_guard;
    logic [14:0] clip_level;
  } hrs_timing_cfg_t;

  typedef struct packed {
    logic [SAMPLE_W-1:0]      samples;
    logic [LOG2N_W-1:0]       log2n;
    logic [2:0]               order;
    logic                     basis_bank;
    logic                     window_bank;
    logic [INDEX_W-1:0]       bin_first;
    logic [SAMPLE_W-1:0]      bin_count;
    logic signed [31:0]       ref_step;
    logic signed [W_CURV-1:0] curvature;
    hrs_mit_cfg_t             mit;
    logic [15:0]              jump_limit;
    logic [15:0]              hold_limit;
    logic [31:0]              residual_limit;
    logic [31:0]              gate_limit;
    logic [3:0]               track_shift;
    logic [7:0]               plaus_limit;
    logic [31:0]              phase_scale;
  } hrs_profile_t;

  typedef struct packed {
    logic signed [W_COEF-1:0] a;
    logic signed [W_COEF-1:0] b;
    logic signed [W_COEF-1:0] c;
    logic signed [W_COEF-1:0] d;
    logic signed [W_COEF-1:0] gr;
    logic signed [W_COEF-1:0] gi;
    logic [3:0]               dc_shift;
  } hrs_cond_cfg_t;

  // Conditioner input lanes: receive channels 0 to 3, then the reference
  localparam int COND_LANES = LANES_PER_BEAT;
  localparam int N_COND_CFG = MAX_CHANNELS + 1;
  localparam int COND_REF_CFG = MAX_CHANNELS;

  // Fixed conditioner latency in cycles, input beat to output beat. The
  // chirp buffer delays the close by this much so the last beats land first.
  localparam int COND_LATENCY = 6;

  // ==========================================================================
  // Beat tag, from chirp timing through the conditioner
  // ==========================================================================

  typedef struct packed {
    logic               store;      // write into the chirp buffer
    logic               bank;       // chirp-buffer bank
    logic [INDEX_W-1:0] index;      // sample number within the chirp
    logic               parity;     // frame parity, selects coefficients
    logic               ref_valid;  // reference sample for the estimator
  } hrs_beat_tag_t;

  // ==========================================================================
  // Counter increments, one field per counter register
  // ==========================================================================

  typedef struct packed {
    logic                 chirps;
    logic                 written;
    logic                 dropped;
    logic [STREAM_W:0]    stray;        // beats this cycle
    logic [STREAM_W:0]    long_beats;
    logic                 short_chirp;
    logic                 misaligned;
    logic                 late;
    logic [CHANNEL_W+1:0] clip;         // clipped samples below S this cycle
    logic [STREAM_W:0]    input_wait;
    logic                 bresp;
    logic                 fit_reject;
    logic                 fit_accept;
    logic                 stale;
    logic                 timeout;
  } hrs_count_evt_t;

endpackage

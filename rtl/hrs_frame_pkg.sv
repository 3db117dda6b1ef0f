// ----------------------------------------------------------------------------
// hrs_frame_pkg.sv : frame processor constants, jobs and records
// ----------------------------------------------------------------------------

package hrs_frame_pkg;

  // ==========================================================================
  // Build limits
  // ==========================================================================

  localparam int FP_MAX_CHANNELS = 16;
  localparam int FP_MAX_LANES = 2;
  localparam int LOG2_NDMIN = 4;
  localparam int LOG2_NDMAX = 9;
  localparam int MAX_CHIRPS = 512;
  localparam int MAX_ROWS = 2048;
  localparam int MAX_SLOTS = 12;
  localparam int LOG2B_MIN = 1;  // DDMA bands B = 2 to 16
  localparam int LOG2B_MAX = 4;
  localparam int MAX_TILE_BINS = 64;
  // Tile half and row half, words per receive channel of the build
  localparam int TILE_WORDS_PER_CHANNEL = 2048;
  localparam int ROW_WORDS_PER_CHANNEL = 512;

  localparam int JOB_QUEUE_DEPTH = 4;
  localparam int CPL_QUEUE_DEPTH = 4;
  localparam int FP_LOG_DEPTH = 16;
  localparam int JOB_COPIES = 2;

  localparam int FP_CHANNEL_W = $clog2(FP_MAX_CHANNELS);
  localparam int CHIRP_W = $clog2(MAX_CHIRPS);  // chirp index
  localparam int CHIRP_COUNT_W = 11;  // M as written, 0 to 2047
  localparam int ROW_W = $clog2(MAX_ROWS);  // row index
  localparam int ROW_COUNT_W = 12;  // R, 1 to 2048
  localparam int BIN_W = 11;  // range bin index
  localparam int SLOT_COUNT_W = 4;
  localparam int TX_W = 4;  // slot or transmitter index, 0 to 11
  localparam int VGROUP_W = 7;  // virtual-channel group, V / P up to 96
  localparam int TILE_BINS_W = $clog2(MAX_TILE_BINS + 1);
  localparam int TILE_BEAT_W = $clog2(MAX_TILE_BINS / 4);
  localparam int ND_LOG2_W = 4;
  localparam int JOB_ID_W = 16;
  localparam int COPY_W = 1;
  localparam int SHIFT_W = 7;  // signed chirp alignment shift

  // ==========================================================================
  // Numeric widths
  // ==========================================================================

  localparam int W_RANGE = 32;  // range cube I and Q
  localparam int W_TILE = 24;  // tile word I and Q
  localparam int TILE_ALIGN = 22;  // aligned peak bit
  localparam int W_DWCOEF = 18;  // Doppler window, 1.0 = 2^17
  localparam int DWIN_FRAC = 17;
  localparam int W_DIN = 25;  // Doppler FFT input
  localparam int W_DOUT = 32;  // Doppler FFT output
  localparam int R_D = W_DIN + LOG2_NDMAX - W_DOUT;  // fixed FFT shift, 2
  localparam int W_CELL = 32;  // written cell I and Q
  localparam int W_FEXP = 8;  // signed exponents
  localparam int W_POWER_SUM = 72;  // exact power sum, below 2^70
  localparam int POWER_MANT_W = 22;
  localparam int POWER_EXP_W = 6;
  localparam int BAND_W = 4;

  // ==========================================================================
  // Bus widths
  // ==========================================================================

  localparam int FP_AXI_ADDR_W = 32;
  localparam int FP_AXI_DATA_W = 256;
  localparam int FP_AXI_ID_W = 4;
  localparam int FP_APB_ADDR_W = 12;
  localparam int FP_APB_DATA_W = 32;
  localparam int FP_MAX_OUTSTANDING_READS = 64;
  localparam int FP_MAX_OUTSTANDING_WRITES = 8;

  // Range-processor chirp header, 64 bytes in two beats
  localparam int HDR_WORDS = 16;

  // ==========================================================================
  // Job descriptor, as pushed by the host
  // ==========================================================================

  typedef enum logic [1:0] {
    MODE_PLAIN = 2'd0,
    MODE_TDM   = 2'd1,
    MODE_DDMA  = 2'd2
  } hrs_job_mode_e;

  typedef struct packed {
    logic [JOB_ID_W-1:0]      id;
    logic [31:0]              cube_base;       // chirp 0 header, 64-byte aligned
    logic [31:0]              chirp_stride;
    logic [31:0]              channel_stride;
    logic [31:0]              frame;
    logic [1:0]               profile;
    logic [3:0]               log2n;
    logic [11:0]              samples;         // S
    logic [BIN_W-1:0]         bin_first;
    logic [CHIRP_COUNT_W-1:0] chirps;          // M
    logic [ND_LOG2_W-1:0]     log2nd;
    logic [BIN_W-1:0]         bin_offset;      // from BIN_FIRST, multiple of 4
    logic [ROW_COUNT_W-1:0]   rows;            // R
    hrs_job_mode_e            mode;
    logic [SLOT_COUNT_W-1:0]  slots;           // T
    logic [2:0]               log2b;           // DDMA bands B = 2^log2b
    logic                     win_bank;
    logic                     wait_frame;      // WAIT
    logic                     irq;
    logic [MAX_SLOTS-1:0][TX_W-1:0] slot_tx; // transmitter of each slot
    logic [31:0]              row_base;
    logic [31:0]              row_stride;
    logic [31:0]              power_base;
    logic [31:0]              power_stride;
  } hrs_job_t;

  // Rejection causes, one bit each
  typedef enum int unsigned {
    REJ_DOPPLER_SIZE = 0,  // N_D outside 16 to 512
    REJ_MODE         = 1,  // MODE = 3
    REJ_CHIRPS       = 2,  // M against N_D and T
    REJ_WORDS        = 3,  // M x C or N_D x V_FFT over the build
    REJ_ROWS         = 4,  // R = 0 or above 2,048
    REJ_OFFSET       = 5,  // bin offset not a multiple of 4
    REJ_SLOTS        = 6   // T, LOG2B or slot table, TDM and DDMA
  } hrs_job_reject_e;

  localparam int JOB_REJ_W = 8;

  // ==========================================================================
  // Job in flight, from the job sequencer to the data path
  // ==========================================================================

  typedef struct packed {
    logic [JOB_ID_W-1:0]      id;
    logic [31:0]              frame;
    logic [31:0]              cube_base;
    logic [31:0]              chirp_stride;
    logic [31:0]              channel_stride;
    logic [BIN_W-1:0]         bin_offset;
    logic [BIN_W-1:0]         bin_first;
    logic [CHIRP_COUNT_W-1:0] chirps;
    logic [CHIRP_COUNT_W-1:0] slot_chirps;     // M_s, M / T in TDM, else M
    logic [ND_LOG2_W-1:0]     log2nd;
    hrs_job_mode_e            mode;
    logic [SLOT_COUNT_W-1:0]  slots;
    logic [2:0]               log2b;
    logic                     win_bank;
    logic [MAX_SLOTS-1:0][TX_W-1:0] slot_tx; // transmitter of each slot
    logic [ROW_COUNT_W-1:0]   rows;
    logic [TILE_BINS_W-1:0]   tile_bins;       // G
    logic signed [W_FEXP-1:0] frame_exp;       // E_f
    logic [15:0]              missing;         // chirps missing
    logic                     all_missing;
    logic [31:0]              row_base;
    logic [31:0]              row_stride;
    logic [31:0]              power_base;
    logic [31:0]              power_stride;
  } hrs_job_run_t;

  // One tile of a job
  typedef struct packed {
    logic [COPY_W-1:0]      copy;
    logic [ROW_W-1:0]       row_first;
    logic [TILE_BINS_W-1:0] bin_count;         // 1 to G
    logic                   last;              // last tile of the job
  } hrs_tile_t;

  // One read beat into the tile buffer
  typedef struct packed {
    logic                     half;
    logic [COPY_W-1:0]        copy;            // job copy, which sets M
    logic [CHIRP_W-1:0]       chirp;
    logic [FP_CHANNEL_W-1:0]  channel;
    logic [TILE_BEAT_W-1:0]   beat;            // four bins a beat
    logic signed [SHIFT_W-1:0] shift;          // alignment s_k
    logic                     error;           // burst had an error response
  } hrs_tile_beat_t;

  // ==========================================================================
  // Doppler FFT block sideband, constant over a block
  // ==========================================================================

  typedef struct packed {
    logic                     first;
    logic                     last;
    logic                     row_first;       // first block of the row
    logic                     row_last;        // last block of the row
    logic                     job_last;        // a block of the job's last row
    logic                     read_error;      // the row's tile had a read error
    logic [COPY_W-1:0]        copy;
    logic [ROW_W-1:0]         row;
    logic [VGROUP_W-1:0]      vgroup;          // TX[t] C / P + g in TDM
    logic [TX_W-1:0]          slot;            // TDM slot t, else 0
    logic [ND_LOG2_W-1:0]     log2n;
    logic signed [W_FEXP-1:0] exponent;        // bin exponent
  } hrs_dop_sb_t;

  // ==========================================================================
  // Output stream, cell buffer to cube writer
  // ==========================================================================

  typedef enum logic [1:0] {
    WRITE_HEADER = 2'd0,
    WRITE_CELLS  = 2'd1,
    WRITE_POWER  = 2'd2
  } hrs_write_kind_e;

  typedef struct packed {
    hrs_write_kind_e   kind;
    logic [COPY_W-1:0] copy;
    logic [ROW_W-1:0]  row;
    logic              region_last;            // last beat of the row or power row
    logic              job_last;               // last beat of the job
  } hrs_write_tag_t;

  // ==========================================================================
  // Completion record
  // ==========================================================================

  typedef enum logic [1:0] {
    JOB_DONE     = 2'd0,
    JOB_REJECTED = 2'd1,
    JOB_FLUSHED  = 2'd2
  } hrs_job_status_e;

  typedef struct packed {
    logic [JOB_ID_W-1:0]    id;
    hrs_job_status_e        status;
    logic [JOB_REJ_W-1:0]   reject_cause;
    logic [31:0]            frame;
    logic [ROW_COUNT_W-1:0] rows;
    logic [15:0]            missing;
    logic [15:0]            read_errors;
    logic [15:0]            write_errors;
  } hrs_job_cpl_t;

  // ==========================================================================
  // Error log
  // ==========================================================================

  typedef enum logic [3:0] {
    FERR_NONE    = 4'h0,
    FERR_REJECT  = 4'h1,
    FERR_MISSING = 4'h2,
    FERR_RRESP   = 4'h3,
    FERR_BRESP   = 4'h4,
    FERR_CPL_OVF = 4'h5
  } hrs_frame_err_code_e;

  typedef struct packed {
    hrs_frame_err_code_e code;
    logic [JOB_ID_W-1:0] job;
    logic [31:0]         detail;
  } hrs_frame_err_rec_t;

  // ==========================================================================
  // Interrupt status bits
  // ==========================================================================

  typedef enum int unsigned {
    FIRQ_JOB_DONE = 0,
    FIRQ_ERROR    = 1,
    FIRQ_LOG_OVF  = 2,
    FIRQ_RRESP    = 3,
    FIRQ_BRESP    = 4,
    FIRQ_REJECT   = 5
  } hrs_frame_irq_e;

  localparam int N_FIRQ = 6;

  // ==========================================================================
  // Counter increments
  // ==========================================================================

  typedef struct packed {
    logic        job_done;
    logic        rejected;
    logic        flushed;
    logic [15:0] missing;                      // chirps, added at once
    logic        rresp;
    logic        bresp;
  } hrs_frame_count_evt_t;

endpackage

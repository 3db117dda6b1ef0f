// ----------------------------------------------------------------------------
// hrs_cell_buffer_formal.sv : row-half and accumulator ownership proofs
// ----------------------------------------------------------------------------

module hrs_cell_buffer_formal
  import hrs_frame_pkg::*;
  import hrs_cell_pkg::*;
#(
    parameter int N_CHANNELS = 4,
    parameter int N_LANES    = 1
) (
    input logic                                  clk,
    input logic                                  fft_cell_valid,
    input logic        [N_LANES-1:0][2*W_DOUT-1:0] fft_cell_data,
    input logic                                  sb_first,
    input logic                                  sb_last,
    input logic                                  sb_row_first,
    input logic                                  sb_row_last,
    input logic                                  sb_job_last,
    input logic                                  sb_read_error,
    input logic        [      COPY_W-1:0]        sb_copy,
    input logic        [       ROW_W-1:0]        sb_row,
    input logic        [    VGROUP_W-1:0]        sb_vgroup,
    input logic        [   ND_LOG2_W-1:0]        sb_log2n,
    input logic signed [      W_FEXP-1:0]        sb_exponent,
    input logic                                  write_cell_ready
);

  // ==========================================================================
  // Jobs: two copies chosen once and held, each a legal plain, TDM or DDMA
  // job
  // ==========================================================================

  hrs_job_run_t job_q[JOB_COPIES];

  // A flop that only holds its value starts from any value and keeps it
  always_ff @(posedge clk) begin
    job_q <= job_q;
  end

  logic                           rst_n;
  hrs_job_run_t [JOB_COPIES-1:0] job_run;

  always_comb begin
    for (int copy = 0; copy < JOB_COPIES; copy++) begin
      job_run[copy] = job_q[copy];
    end
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  hrs_dop_sb_t    fft_cell_sb;
  logic           cell_dop_en;
  logic           cell_write_valid;
  logic [FP_AXI_DATA_W-1:0] cell_write_data;
  hrs_write_tag_t cell_write_tag;

  always_comb begin
    fft_cell_sb            = '0;
    fft_cell_sb.first      = sb_first;
    fft_cell_sb.last       = sb_last;
    fft_cell_sb.row_first  = sb_row_first;
    fft_cell_sb.row_last   = sb_row_last;
    fft_cell_sb.job_last   = sb_job_last;
    fft_cell_sb.read_error = sb_read_error;
    fft_cell_sb.copy       = sb_copy;
    fft_cell_sb.row        = sb_row;
    fft_cell_sb.vgroup     = sb_vgroup;
    fft_cell_sb.log2n      = sb_log2n;
    fft_cell_sb.exponent   = sb_exponent;
  end

  hrs_cell_buffer #(
      .N_CHANNELS(N_CHANNELS),
      .N_LANES   (N_LANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_run         (job_run),
      .cell_dop_en     (cell_dop_en),
      .fft_cell_valid  (fft_cell_valid),
      .fft_cell_data   (fft_cell_data),
      .fft_cell_sb     (fft_cell_sb),
      .cell_write_valid(cell_write_valid),
      .cell_write_data (cell_write_data),
      .cell_write_tag  (cell_write_tag),
      .write_cell_ready(write_cell_ready)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // ==========================================================================
  // Doppler engine: a row keeps its job copy and N_D from its first bin on
  // ==========================================================================

  // The block and row flags are otherwise free, so rows of any length and
  // any order of blocks are taken, and a row may even open without its
  // first bin
  logic                 take;
  logic                 take_row_first;
  logic                 row_open_q;
  logic [   COPY_W-1:0] row_copy_q;
  logic [ND_LOG2_W-1:0] row_log2n_q;
  hrs_job_run_t         take_job;

  assign take           = cell_dop_en && fft_cell_valid;
  assign take_row_first = take && sb_first && sb_row_first;
  assign take_job       = job_run[sb_copy];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
    end else if (take) begin
      row_open_q <= !(sb_last && sb_row_last);
    end
  end

  always_ff @(posedge clk) begin
    if (take_row_first) begin
      row_copy_q  <= sb_copy;
      row_log2n_q <= sb_log2n;
    end
  end

  for (genvar copy = 0; copy < JOB_COPIES; copy++) begin : g_job
    always_comb begin
      if (rst_n) begin
        job_mode_m : assume (job_q[copy].mode != 2'd3);
        job_tdm_m :
        assume (job_q[copy].mode != MODE_TDM
                || (job_q[copy].slots != '0 && job_q[copy].slots <= SLOT_COUNT_W'(MAX_SLOTS)));
        job_ddma_m :
        assume (job_q[copy].mode != MODE_DDMA
                || (job_q[copy].log2b >= 3'(LOG2B_MIN) && job_q[copy].log2b <= 3'(LOG2B_MAX)
                    && job_q[copy].slots != '0
                    && 5'(job_q[copy].slots) < (5'd1 << job_q[copy].log2b)));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // N_D of 16 to 512, and at most 512 words a channel in a TDM row
      if (take) begin
        size_m :
        assume (sb_log2n >= ND_LOG2_W'(LOG2_NDMIN) && sb_log2n <= ND_LOG2_W'(LOG2_NDMAX));
        tdm_words_m :
        assume (take_job.mode != MODE_TDM
                || (32'(take_job.slots) << sb_log2n) <= 32'(ROW_WORDS_PER_CHANNEL));
      end
      if (take && row_open_q && !(sb_first && sb_row_first)) begin
        row_copy_m : assume (sb_copy == row_copy_q && sb_log2n == row_log2n_q);
      end
    end
  end

  // ==========================================================================
  // Power path stages, as the accumulators see them
  // ==========================================================================

  logic [5:0] stage_valid;
  logic [5:0] stage_half;
  logic       sum_read;
  logic       sum_read_half;
  logic       band_read;
  logic       band_half;
  logic [1:0] band_owns;

  assign stage_valid = {dut.u_power.valid_s6, dut.u_power.valid_s5, dut.u_power.valid_s4,
                        dut.u_power.valid_s3, dut.u_power.valid_s2, dut.u_power.valid_s1};
  assign stage_half = {dut.u_power.bin_s6.half, dut.u_power.bin_s5.half, dut.u_power.bin_s4.half,
                       dut.u_power.bin_s3.half, dut.u_power.bin_s2.half, dut.u_power.bin_s1.half};
  assign sum_read = dut.u_power.valid_s1 && !dut.u_power.bin_s1.first_block;
  assign sum_read_half = dut.u_power.bin_s1.half;
  assign band_read = dut.band_power_acc_read;
  assign band_half = dut.band_power_acc_half;

  // The band choice holds a half from the end of its row until its last
  // power beat
  for (genvar half = 0; half < 2; half++) begin : g_owns
    assign band_owns[half] = dut.u_band.pending_q[half]
        || (dut.u_band.busy_q && dut.u_band.half_q == 1'(half));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar half = 0; half < 2; half++) begin : g_half
    always_comb begin
      if (rst_n) begin
        // Row halves: written only while not complete, read only when
        // complete, the power row from one source
        write_open_half_a :
        assert (!((|dut.cell_port_we_q[half]) || dut.power_write_en[half])
                || !dut.complete_q[half]);
        read_complete_half_a :
        assert (!(dut.read_cell_bank_en[half] || dut.read_cell_power_en[half])
                || dut.complete_q[half]);
        power_one_source_a :
        assert (!(dut.power_band_write[half] && dut.power_cell_beat_valid
                  && dut.power_cell_beat.half == 1'(half)));
        release_complete_a :
        assert (!dut.read_cell_release[half]
                || (dut.busy_q[half] && dut.complete_q[half]));
        complete_busy_a :
        assert (!dut.complete_set[half] || (dut.busy_q[half] && !dut.complete_q[half]));

        // Accumulators: a half that the band choice holds is neither read
        // nor written by the power path, and the band choice reads only a
        // half that is busy and not yet complete
        band_owned_idle_a :
        assert (!band_owns[half]
                || (stage_valid & ~(stage_half ^ {6{1'(half)}})) == '0);
        band_read_owned_a :
        assert (!(band_read && band_half == 1'(half)) || band_owns[half]);
        band_read_busy_a :
        assert (!(band_read && band_half == 1'(half))
                || (dut.busy_q[half] && !dut.complete_q[half]));
        band_write_busy_a :
        assert (!dut.power_band_write[half]
                || (dut.busy_q[half] && !dut.complete_q[half]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      take_free_half_a : assert (!take || !dut.busy_q[dut.wr_half_q]);
      stop_both_busy_a : assert (dut.dop_en_q || &dut.busy_q);
      acc_one_reader_a : assert (!(band_read && sum_read && band_half == sum_read_half));
    end
  end

  // Reachability: a DDMA row's band choice while the next row is summed
  // into the other half, both halves busy, and a half released after its
  // band choice and taken again
  logic band_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_done_q <= 1'b0;
    end else if (dut.u_band.row_done && dut.u_band.half_q == 1'b0) begin
      band_done_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      band_beside_sum_c : cover (band_read && sum_read && band_half != sum_read_half);
      both_busy_c : cover (dut.busy_q == 2'b11);
      band_refill_c : cover (band_done_q && take && dut.wr_half_q == 1'b0);
    end
  end

endmodule

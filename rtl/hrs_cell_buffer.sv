// ----------------------------------------------------------------------------
// hrs_cell_buffer.sv : Doppler row halves, power and row header
// ----------------------------------------------------------------------------

module hrs_cell_buffer
  import hrs_frame_pkg::*;
  import hrs_cell_pkg::*;
#(
    parameter int N_CHANNELS = 16,
    parameter int N_LANES    = 2
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  hrs_job_run_t   [   JOB_COPIES-1:0]               job_run,
    output logic                                             cell_dop_en,
    input  logic                                             fft_cell_valid,
    input  logic           [      N_LANES-1:0][2*W_DOUT-1:0] fft_cell_data,
    // verilator lint_off UNUSEDSIGNAL
    // The slot is read by the bound checker only, the vgroup places the words
    input  hrs_dop_sb_t                                      fft_cell_sb,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                             cell_write_valid,
    output logic           [FP_AXI_DATA_W-1:0]               cell_write_data,
    output hrs_write_tag_t                                   cell_write_tag,
    input  logic                                             write_cell_ready
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int N_HALVES = CELL_HALVES;
  localparam int N_BANKS = FP_AXI_DATA_W / (2 * W_CELL);  // words per cell beat
  localparam int BANK_SEL_W = $clog2(N_BANKS);
  localparam int BEATS_PER_CELL = N_CHANNELS / N_BANKS;
  localparam int BANK_DEPTH = ROW_WORDS_PER_CHANNEL * BEATS_PER_CELL;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int WORD_W = 2 * W_DOUT;

  // ==========================================================================
  // Row halves, write pointer and flow control
  // ==========================================================================

  logic                                     take;
  logic                                     take_row_first;
  logic                                     take_row_end;
  logic                                     wr_half_q;
  logic          [N_HALVES-1:0]             busy_q;
  logic          [N_HALVES-1:0]             busy_next;
  logic          [N_HALVES-1:0]             complete_q;
  logic          [N_HALVES-1:0]             complete_set;
  logic          [N_HALVES-1:0]             read_cell_release;
  logic                                     dop_en_q;
  hrs_cell_row_t [N_HALVES-1:0]             half_row_q;
  logic          [N_HALVES-1:0][W_DOUT-1:0] half_peak_q;

  assign take           = dop_en_q && fft_cell_valid;
  assign take_row_first = take && fft_cell_sb.first && fft_cell_sb.row_first;
  assign take_row_end   = take && fft_cell_sb.last && fft_cell_sb.row_last;
  assign cell_dop_en    = dop_en_q;

  always_comb begin
    for (int h = 0; h < N_HALVES; h++) begin
      busy_next[h] = (busy_q[h] || (take_row_end && wr_half_q == 1'(h))) && !read_cell_release[h];
    end
  end

  // The Doppler path stops in the clock after both halves have become busy,
  // so no bin is ever taken into a busy half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_half_q  <= 1'b0;
      busy_q     <= '0;
      complete_q <= '0;
      dop_en_q   <= 1'b1;
    end else begin
      busy_q     <= busy_next;
      complete_q <= (complete_q | complete_set) & ~read_cell_release;
      dop_en_q   <= !(&busy_next);
      if (take_row_end) begin
        wr_half_q <= ~wr_half_q;
      end
    end
  end

  // Row sideband, kept from the first bin of the row's first block
  always_ff @(posedge clk) begin
    for (int h = 0; h < N_HALVES; h++) begin
      if (take_row_first && wr_half_q == 1'(h)) begin
        half_row_q[h].copy       <= fft_cell_sb.copy;
        half_row_q[h].row        <= fft_cell_sb.row;
        half_row_q[h].log2n      <= fft_cell_sb.log2n;
        half_row_q[h].exponent   <= fft_cell_sb.exponent;
        half_row_q[h].read_error <= fft_cell_sb.read_error;
        half_row_q[h].job_last   <= fft_cell_sb.job_last;
      end
    end
  end

  // ==========================================================================
  // Bin taken
  // ==========================================================================

  // A row holds V_FFT words a bin: C in plain and DDMA mode, T C in TDM mode
  logic          [CELL_INDEX_W-1:0] cell_count_q;
  logic          [CELL_INDEX_W-1:0] cell_index;
  // verilator lint_off UNUSEDSIGNAL
  // Only the mode and slot count of the job are read
  hrs_job_run_t                     take_job;
  // verilator lint_on UNUSEDSIGNAL
  logic          [SLOT_COUNT_W-1:0] take_slots;
  hrs_cell_bin_t                    cell_power_bin;

  assign cell_index = fft_cell_sb.first ? '0 : cell_count_q;
  assign take_job   = job_run[fft_cell_sb.copy];
  assign take_slots = take_job.mode == MODE_TDM ? take_job.slots : SLOT_COUNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_count_q <= '0;
    end else if (take) begin
      cell_count_q <= cell_index + 1'b1;
    end
  end

  always_comb begin
    cell_power_bin             = '0;
    cell_power_bin.half        = wr_half_q;
    cell_power_bin.index       = cell_index;
    cell_power_bin.first_block = fft_cell_sb.row_first;
    cell_power_bin.last_block  = fft_cell_sb.row_last;
    cell_power_bin.row_first   = fft_cell_sb.first && fft_cell_sb.row_first;
    cell_power_bin.row_end     = fft_cell_sb.last && fft_cell_sb.row_last;
    cell_power_bin.ddma        = take_job.mode == MODE_DDMA;
  end

  // ==========================================================================
  // Cell RAMs, four banks a half
  // ==========================================================================

  // Word v of cell d is in bank v mod 4 at d V / 4 + floor(v / 4). The
  // block of vgroup g fills words gP to gP + P - 1 of every bin, so its
  // address starts at floor(gP / 4) and steps by V / 4 from bin to bin.
  // Every macro pin is driven from a port register, which is loaded by the
  // write side in the clock a bin is taken and by the read side in the
  // clock a read is issued. A half is never both written and read, so the
  // two never meet on one port.
  logic [   VGROUP_W+1:0]                          base_channel;
  logic [BANK_ADDR_W-1:0]                          write_stride;
  logic [BANK_ADDR_W-1:0]                          write_addr;
  logic [BANK_ADDR_W-1:0]                          write_next_q;
  logic [    N_BANKS-1:0]                          write_bank;
  logic [    N_BANKS-1:0][ WORD_W-1:0]             write_word;
  logic [   N_HALVES-1:0]                          read_cell_bank_en;
  logic [BANK_ADDR_W-1:0]                          read_cell_bank_addr;
  logic [   N_HALVES-1:0][N_BANKS-1:0]             cell_port_en_q;
  logic [   N_HALVES-1:0][N_BANKS-1:0]             cell_port_we_q;
  logic [BANK_ADDR_W-1:0]                          cell_port_addr_q     [N_HALVES];
  logic [    N_BANKS-1:0][ WORD_W-1:0]             cell_port_wdata_q;
  logic [   N_HALVES-1:0][N_BANKS-1:0][WORD_W-1:0] cell_read_bank_rdata;

  assign base_channel = (VGROUP_W + 2)'(fft_cell_sb.vgroup) * (VGROUP_W + 2)'(N_LANES);
  assign write_stride = BANK_ADDR_W'(take_slots) * BANK_ADDR_W'(BEATS_PER_CELL);
  assign write_addr   = fft_cell_sb.first ? BANK_ADDR_W'(base_channel >> BANK_SEL_W) : write_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_next_q <= '0;
    end else if (take) begin
      write_next_q <= write_addr + write_stride;
    end
  end

  always_comb begin
    logic [BANK_SEL_W-1:0] lane_bank;
    write_bank = '0;
    write_word = '0;
    for (int l = 0; l < N_LANES; l++) begin
      lane_bank             = BANK_SEL_W'(base_channel) + BANK_SEL_W'(l);
      write_bank[lane_bank] = 1'b1;
      write_word[lane_bank] = fft_cell_data[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_port_en_q <= '0;
      cell_port_we_q <= '0;
    end else begin
      for (int h = 0; h < N_HALVES; h++) begin
        for (int b = 0; b < N_BANKS; b++) begin
          cell_port_we_q[h][b] <= take && wr_half_q == 1'(h) && write_bank[b];
          cell_port_en_q[h][b] <= (take && wr_half_q == 1'(h) && write_bank[b]) ||
              read_cell_bank_en[h];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < N_HALVES; h++) begin
      if (take && wr_half_q == 1'(h)) begin
        cell_port_addr_q[h] <= write_addr;
      end else if (read_cell_bank_en[h]) begin
        cell_port_addr_q[h] <= read_cell_bank_addr;
      end
    end
    if (take) begin
      cell_port_wdata_q <= write_word;
    end
  end

  for (genvar h = 0; h < N_HALVES; h++) begin : g_half
    for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
      hrs_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) u_cells (
          .clk      (clk),
          .ram_en   (cell_port_en_q[h][b]),
          .ram_we   (cell_port_we_q[h][b]),
          .ram_addr (cell_port_addr_q[h]),
          .ram_wdata(cell_port_wdata_q[b]),
          .ram_rdata(cell_read_bank_rdata[h][b])
      );
    end
  end

  // ==========================================================================
  // Bin powers, row peak and power row
  // ==========================================================================

  logic                              band_power_acc_read;
  logic                              band_power_acc_half;
  logic           [CELL_INDEX_W-1:0] band_power_acc_addr;
  logic           [ W_POWER_SUM-1:0] power_band_acc_rdata;
  logic                              power_band_row_end;
  logic                              power_band_row_half;
  logic                              power_cell_peak_valid;
  logic                              power_cell_peak_half;
  logic           [      W_DOUT-1:0] power_cell_peak;
  logic                              power_cell_beat_valid;
  hrs_cell_beat_t                    power_cell_beat;

  hrs_cell_power #(
      .N_LANES(N_LANES)
  ) u_power (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cell_power_valid     (take),
      .cell_power_bin       (cell_power_bin),
      .cell_power_data      (fft_cell_data),
      .band_power_acc_read  (band_power_acc_read),
      .band_power_acc_half  (band_power_acc_half),
      .band_power_acc_addr  (band_power_acc_addr),
      .power_band_acc_rdata (power_band_acc_rdata),
      .power_band_row_end   (power_band_row_end),
      .power_band_row_half  (power_band_row_half),
      .power_cell_peak_valid(power_cell_peak_valid),
      .power_cell_peak_half (power_cell_peak_half),
      .power_cell_peak      (power_cell_peak),
      .power_cell_beat_valid(power_cell_beat_valid),
      .power_cell_beat      (power_cell_beat)
  );

  always_ff @(posedge clk) begin
    for (int h = 0; h < N_HALVES; h++) begin
      if (power_cell_peak_valid && power_cell_peak_half == 1'(h)) begin
        half_peak_q[h] <= power_cell_peak;
      end
    end
  end

  // ==========================================================================
  // DDMA band choice
  // ==========================================================================

  logic           band_cell_beat_valid;
  hrs_cell_beat_t band_cell_beat;

  hrs_cell_band u_band (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_run             (job_run),
      .cell_band_row       (half_row_q),
      .power_band_row_end  (power_band_row_end),
      .power_band_row_half (power_band_row_half),
      .band_power_acc_read (band_power_acc_read),
      .band_power_acc_half (band_power_acc_half),
      .band_power_acc_addr (band_power_acc_addr),
      .power_band_acc_rdata(power_band_acc_rdata),
      .band_cell_beat_valid(band_cell_beat_valid),
      .band_cell_beat      (band_cell_beat)
  );

  // ==========================================================================
  // Power RAMs, one a half
  // ==========================================================================

  // A half's power row comes from the power path (plain and TDM rows) or
  // from the band choice (DDMA rows), never from both, because the half
  // holds one row until it is read
  logic           [    N_HALVES-1:0]                    power_write_en;
  logic           [    N_HALVES-1:0]                    power_band_write;
  hrs_cell_beat_t                                       power_write_beat      [N_HALVES];
  logic           [    N_HALVES-1:0]                    read_cell_power_en;
  logic           [POWER_ADDR_W-1:0]                    read_cell_power_addr;
  logic           [    N_HALVES-1:0]                    power_read_q;
  logic           [POWER_ADDR_W-1:0]                    power_read_addr_q;
  logic           [    N_HALVES-1:0][FP_AXI_DATA_W-1:0] cell_read_power_rdata;

  // The power read waits one clock, so that it meets the cell reads, whose
  // port registers take that clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_read_q <= '0;
    end else begin
      power_read_q <= read_cell_power_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_cell_power_en != '0) begin
      power_read_addr_q <= read_cell_power_addr;
    end
  end

  for (genvar h = 0; h < N_HALVES; h++) begin : g_power
    assign power_band_write[h] = band_cell_beat_valid && band_cell_beat.half == 1'(h);
    assign power_write_en[h] = power_band_write[h] ||
        (power_cell_beat_valid && power_cell_beat.half == 1'(h));
    assign power_write_beat[h] = power_band_write[h] ? band_cell_beat : power_cell_beat;
    assign complete_set[h] = power_write_en[h] && power_write_beat[h].row_end;

    hrs_ram_sp #(
        .DEPTH(POWER_DEPTH),
        .WIDTH(FP_AXI_DATA_W)
    ) u_power_row (
        .clk      (clk),
        .ram_en   (power_write_en[h] || power_read_q[h]),
        .ram_we   (power_write_en[h]),
        .ram_addr (power_write_en[h] ? power_write_beat[h].addr : power_read_addr_q),
        .ram_wdata(power_write_beat[h].data),
        .ram_rdata(cell_read_power_rdata[h])
    );
  end

  // ==========================================================================
  // Read side
  // ==========================================================================

  hrs_cell_read #(
      .N_CHANNELS(N_CHANNELS)
  ) u_read (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_run              (job_run),
      .cell_read_complete   (complete_q),
      .cell_read_row        (half_row_q),
      .cell_read_peak       (half_peak_q),
      .read_cell_bank_en    (read_cell_bank_en),
      .read_cell_bank_addr  (read_cell_bank_addr),
      .cell_read_bank_rdata (cell_read_bank_rdata),
      .read_cell_power_en   (read_cell_power_en),
      .read_cell_power_addr (read_cell_power_addr),
      .cell_read_power_rdata(cell_read_power_rdata),
      .read_cell_release    (read_cell_release),
      .cell_write_valid     (cell_write_valid),
      .cell_write_data      (cell_write_data),
      .cell_write_tag       (cell_write_tag),
      .write_cell_ready     (write_cell_ready)
  );

  // Elaboration checks
  if (N_CHANNELS % N_BANKS != 0 || N_CHANNELS % N_LANES != 0 || N_BANKS % N_LANES != 0 ||
      N_CHANNELS > FP_MAX_CHANNELS || N_LANES > FP_MAX_LANES ||
      POWER_PER_BEAT * POWER_WORD_W != FP_AXI_DATA_W) begin : g_bad_build
    $error("hrs_cell_buffer: N_CHANNELS or N_LANES outside the build rules");
  end

endmodule

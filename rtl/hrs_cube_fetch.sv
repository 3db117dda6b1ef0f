// ----------------------------------------------------------------------------
// hrs_cube_fetch.sv : AXI4 read manager for headers and tiles
// ----------------------------------------------------------------------------

module hrs_cube_fetch
  import hrs_frame_pkg::*;
#(
    parameter int N_CHANNELS = 16
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Job sequencer
    input  hrs_job_run_t       [   JOB_COPIES-1:0]       job_run,
    input  logic                                         job_fetch_hdr_valid,
    input  logic                                         job_fetch_hdr_copy,
    output logic                                         fetch_job_hdr_ready,
    output logic                                         fetch_job_hdr_valid,
    output logic               [      CHIRP_W-1:0]       fetch_job_hdr_chirp,
    output logic               [    HDR_WORDS-1:0][31:0] fetch_job_hdr_words,
    output logic                                         fetch_job_hdr_error,
    output logic                                         fetch_job_hdr_done,
    input  logic                                         job_fetch_tile_valid,
    input  hrs_tile_t                                    job_fetch_tile,
    output logic                                         fetch_job_tile_ready,
    output logic                                         fetch_job_lookup_valid,
    output logic                                         fetch_job_lookup_copy,
    output logic               [      CHIRP_W-1:0]       fetch_job_lookup_chirp,
    input  logic                                         job_fetch_lookup_used,
    input  logic signed        [      SHIFT_W-1:0]       job_fetch_lookup_shift,
    output logic                                         fetch_job_reads_done,
    output logic                                         fetch_job_read_error,
    output logic                                         fetch_job_read_error_copy,
    // Corner turn
    input  logic               [              1:0]       turn_fetch_half_free,
    output logic                                         fetch_turn_beat_valid,
    output hrs_tile_beat_t                               fetch_turn_beat,
    output logic               [FP_AXI_DATA_W-1:0]       fetch_turn_beat_data,
    output logic                                         fetch_turn_tile_valid,
    output logic                                         fetch_turn_tile_half,
    output hrs_tile_t                                    fetch_turn_tile,
    // Registers
    output logic                                         fetch_regs_err_valid,
    output hrs_frame_err_rec_t                           fetch_regs_err,
    output logic                                         fetch_regs_rresp,
    // AXI4 read manager
    output logic               [  FP_AXI_ID_W-1:0]       m_axi_arid,
    output logic               [FP_AXI_ADDR_W-1:0]       m_axi_araddr,
    output logic               [              7:0]       m_axi_arlen,
    output logic               [              2:0]       m_axi_arsize,
    output logic               [              1:0]       m_axi_arburst,
    output logic               [              3:0]       m_axi_arcache,
    output logic               [              2:0]       m_axi_arprot,
    output logic                                         m_axi_arvalid,
    input  logic                                         m_axi_arready,
    input  logic               [  FP_AXI_ID_W-1:0]       m_axi_rid,
    input  logic               [FP_AXI_DATA_W-1:0]       m_axi_rdata,
    input  logic               [              1:0]       m_axi_rresp,
    input  logic                                         m_axi_rlast,
    input  logic                                         m_axi_rvalid,
    output logic                                         m_axi_rready
);

  localparam int BEAT_ADDR_W = FP_AXI_ADDR_W - 5;
  localparam int PAGE_W = 7;  // beats of a 4 KB page
  localparam int BURST_BEATS_W = 5;  // 1 to 16 beats
  localparam int CHANNEL_W = N_CHANNELS > 1 ? $clog2(N_CHANNELS) : 1;
  localparam int TAG_DEPTH = FP_MAX_OUTSTANDING_READS;
  localparam int CHIRP_DEPTH = 4;
  localparam int CHIRP_COUNT_Q_W = $clog2(CHIRP_DEPTH + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic unused_chirp_almost_full;
  logic unused_tag_almost_full;

  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;

  // A used chirp of a tile, its channel 0 at the tile's first bin
  typedef struct packed {
    logic [CHIRP_W-1:0]        chirp;
    logic signed [SHIFT_W-1:0] shift;
    beat_addr_t                addr;
    logic                      half;
    logic                      last;
  } chirp_entry_t;

  // One burst requested and not yet complete
  typedef struct packed {
    logic                      header;
    logic                      last;     // last header of the pass, last burst of the tile
    logic [COPY_W-1:0]         copy;
    logic                      half;
    logic [CHIRP_W-1:0]        chirp;
    logic [FP_CHANNEL_W-1:0]   channel;
    logic [TILE_BEAT_W-1:0]    beat;     // first beat of the burst in its channel
    logic signed [SHIFT_W-1:0] shift;
    beat_addr_t                addr;
  } read_tag_t;

  // One burst on its way to the AR port
  typedef struct packed {
    beat_addr_t addr;
    logic [7:0] len;
    logic       job_last;  // last burst of the job's reads
  } ar_burst_t;


  // ==========================================================================
  // Tile halves
  // ==========================================================================

  // A half is claimed when its tile is taken, and released once the tile
  // has been handed over and the corner turn has shown the half as busy
  logic      [1:0]                    half_claim_q;
  logic      [1:0]                    half_handed_q;
  logic                               next_half_q;
  hrs_tile_t [1:0]                    half_tile_q;
  logic      [1:0][BURST_BEATS_W-1:0] half_beats_q;
  logic                               tile_take;
  logic                               walk_busy_q;

  assign fetch_job_tile_ready = !walk_busy_q && turn_fetch_half_free[next_half_q] &&
      !half_claim_q[next_half_q];
  assign tile_take = job_fetch_tile_valid && fetch_job_tile_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_half_q <= 1'b0;
    end else if (tile_take) begin
      next_half_q <= ~next_half_q;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_claim_q[h]  <= 1'b0;
        half_handed_q[h] <= 1'b0;
      end else if (tile_take && next_half_q == 1'(h)) begin
        half_claim_q[h] <= 1'b1;
      end else if (fetch_turn_tile_valid && fetch_turn_tile_half == 1'(h)) begin
        half_handed_q[h] <= 1'b1;
      end else if (half_handed_q[h] && !turn_fetch_half_free[h]) begin
        half_claim_q[h]  <= 1'b0;
        half_handed_q[h] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (tile_take && next_half_q == 1'(h)) begin
        half_tile_q[h]  <= job_fetch_tile;
        half_beats_q[h] <= BURST_BEATS_W'((job_fetch_tile.bin_count + TILE_BINS_W'(3)) >> 2);
      end
    end
  end

  // ==========================================================================
  // Chirp walker
  // ==========================================================================

  logic         [  CHIRP_COUNT_W-1:0] walk_chirps;
  logic         [               25:0] walk_chirp_stride;
  logic         [               25:0] take_cube_base;
  logic         [          BIN_W-1:0] take_bin_offset;
  logic                               take_all_missing;
  logic                               walking_q;
  logic                               walk_half_q;
  logic         [         COPY_W-1:0] walk_copy_q;
  logic         [        CHIRP_W-1:0] walk_chirp_q;
  beat_addr_t                         walk_addr_q;
  logic                               walk_last;
  logic                               lookup_fire;
  logic                               lookup_q;
  logic         [        CHIRP_W-1:0] lookup_chirp_q;
  beat_addr_t                         lookup_addr_q;
  logic                               lookup_last_q;
  logic                               pending_q;
  chirp_entry_t                       pending_entry_q;
  logic                               flush_q;
  logic                               empty_tile_q;
  logic                               empty_fire;
  logic                               chirp_push;
  chirp_entry_t                       chirp_push_data;
  logic                               chirp_full;
  logic                               chirp_empty;
  logic         [CHIRP_COUNT_Q_W-1:0] chirp_count;
  logic                               chirp_pop;
  chirp_entry_t                       chirp_head;
  logic         [               11:0] tile_first_bin;
  beat_addr_t                         tile_first_beat;

  // Cube base and chirp stride are taken with bits 5 to 0 cleared
  assign walk_chirps = job_run[walk_copy_q].chirps;
  assign walk_chirp_stride = job_run[walk_copy_q].chirp_stride[31:6];
  assign take_cube_base = job_run[job_fetch_tile.copy].cube_base[31:6];
  assign take_bin_offset = job_run[job_fetch_tile.copy].bin_offset;
  assign take_all_missing = job_run[job_fetch_tile.copy].all_missing;
  assign walk_last = {2'b00, walk_chirp_q} == walk_chirps - CHIRP_COUNT_W'(1);

  // Beat address of chirp 0, channel 0, at the tile's first bin
  assign tile_first_bin = 12'(take_bin_offset) + 12'(job_fetch_tile.row_first);
  assign tile_first_beat = {take_cube_base, 1'b0} + BEAT_ADDR_W'(tile_first_bin[11:2]) +
      BEAT_ADDR_W'(2);

  // A lookup is made only when its result, and the one resolving now, have
  // room in the chirp queue
  assign lookup_fire = walking_q && 32'(chirp_count) + 32'(lookup_q) < 32'(CHIRP_DEPTH);

  assign fetch_job_lookup_valid = lookup_fire;
  assign fetch_job_lookup_copy = walk_copy_q;
  assign fetch_job_lookup_chirp = walk_chirp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q    <= 1'b0;
      walk_half_q  <= 1'b0;
      walk_copy_q  <= '0;
      walk_chirp_q <= '0;
      walk_addr_q  <= '0;
    end else if (tile_take) begin
      walking_q    <= !take_all_missing;
      walk_half_q  <= next_half_q;
      walk_copy_q  <= job_fetch_tile.copy;
      walk_chirp_q <= '0;
      walk_addr_q  <= tile_first_beat;
    end else if (lookup_fire) begin
      walking_q    <= !walk_last;
      walk_chirp_q <= walk_chirp_q + CHIRP_W'(1);
      walk_addr_q  <= walk_addr_q + {walk_chirp_stride, 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
    end else begin
      lookup_q <= lookup_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_fire) begin
      lookup_chirp_q <= walk_chirp_q;
      lookup_addr_q  <= walk_addr_q;
      lookup_last_q  <= walk_last;
    end
  end

  // A used chirp waits in the pending entry until the next used chirp or
  // the end of the walk shows whether it is the tile's last
  always_comb begin
    chirp_push      = 1'b0;
    chirp_push_data = pending_entry_q;
    if (flush_q) begin
      chirp_push           = !chirp_full;
      chirp_push_data.last = 1'b1;
    end else if (lookup_q && pending_q && (job_fetch_lookup_used || lookup_last_q)) begin
      chirp_push           = 1'b1;
      chirp_push_data.last = !job_fetch_lookup_used;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      flush_q   <= 1'b0;
    end else if (flush_q) begin
      if (!chirp_full) begin
        pending_q <= 1'b0;
        flush_q   <= 1'b0;
      end
    end else if (lookup_q) begin
      if (job_fetch_lookup_used) begin
        pending_q <= 1'b1;
        flush_q   <= lookup_last_q;
      end else if (lookup_last_q) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_q && job_fetch_lookup_used) begin
      pending_entry_q.chirp <= lookup_chirp_q;
      pending_entry_q.shift <= job_fetch_lookup_shift;
      pending_entry_q.addr  <= lookup_addr_q;
      pending_entry_q.half  <= walk_half_q;
      pending_entry_q.last  <= 1'b0;
    end
  end

  // Tile without a used chirp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_tile_q <= 1'b0;
    end else if (tile_take) begin
      empty_tile_q <= take_all_missing;
    end else if (lookup_q && lookup_last_q && !job_fetch_lookup_used && !pending_q) begin
      empty_tile_q <= 1'b1;
    end else if (empty_fire) begin
      empty_tile_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
    end else if (tile_take) begin
      walk_busy_q <= 1'b1;
    end else if ((flush_q && !chirp_full) || empty_fire ||
                 (lookup_q && lookup_last_q && !job_fetch_lookup_used && pending_q)) begin
      walk_busy_q <= 1'b0;
    end
  end

  hrs_fifo #(
      .DEPTH(CHIRP_DEPTH),
      .WIDTH($bits(chirp_entry_t))
  ) chirps (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (chirp_push),
      .fifo_push_data  (chirp_push_data),
      .fifo_full       (chirp_full),
      .fifo_almost_full(unused_chirp_almost_full),
      .fifo_pop        (chirp_pop),
      .fifo_pop_data   (chirp_head),
      .fifo_empty      (chirp_empty),
      .fifo_count      (chirp_count)
  );

  // ==========================================================================
  // Burst maker
  // ==========================================================================

  logic       [  BEAT_ADDR_W-1:0] gen_channel_stride;
  logic       [       COPY_W-1:0] gen_copy;
  logic                           gen_job_last;
  logic       [    CHANNEL_W-1:0] gen_channel_q;
  beat_addr_t                     gen_base_q;
  logic                           gen_second_q;
  beat_addr_t                     gen_second_addr_q;
  logic       [BURST_BEATS_W-1:0] gen_second_beats_q;
  logic       [  TILE_BEAT_W-1:0] gen_second_first_q;
  beat_addr_t                     gen_base;
  beat_addr_t                     gen_addr;
  logic       [BURST_BEATS_W-1:0] gen_total;
  logic       [         PAGE_W:0] gen_room;
  logic                           gen_split;
  logic       [BURST_BEATS_W-1:0] gen_beats;
  logic                           gen_channel_last;
  logic                           gen_valid;
  logic                           gen_take;
  read_tag_t                      gen_tag;

  assign gen_copy = half_tile_q[chirp_head.half].copy;
  assign gen_job_last = half_tile_q[chirp_head.half].last;
  assign gen_channel_stride = job_run[gen_copy].channel_stride[31:5];
  assign gen_total = half_beats_q[chirp_head.half];
  assign gen_valid = !chirp_empty;

  assign gen_base = gen_channel_q == '0 ? chirp_head.addr : gen_base_q;
  assign gen_addr = gen_second_q ? gen_second_addr_q : gen_base;
  assign gen_room = (PAGE_W + 1)'(1 << PAGE_W) - (PAGE_W + 1)'(gen_addr[PAGE_W-1:0]);
  assign gen_split = !gen_second_q && (PAGE_W + 1)'(gen_total) > gen_room;
  assign gen_beats = gen_second_q ? gen_second_beats_q :
      gen_split ? BURST_BEATS_W'(gen_room) : gen_total;
  assign gen_channel_last = gen_channel_q == CHANNEL_W'(N_CHANNELS - 1);
  assign chirp_pop = gen_take && !gen_split && gen_channel_last;

  always_comb begin
    gen_tag         = '0;
    gen_tag.header  = 1'b0;
    gen_tag.last    = chirp_head.last && gen_channel_last && !gen_split;
    gen_tag.copy    = gen_copy;
    gen_tag.half    = chirp_head.half;
    gen_tag.chirp   = chirp_head.chirp;
    gen_tag.channel = FP_CHANNEL_W'(gen_channel_q);
    gen_tag.beat    = gen_second_q ? gen_second_first_q : '0;
    gen_tag.shift   = chirp_head.shift;
    gen_tag.addr    = gen_addr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_channel_q <= '0;
      gen_second_q  <= 1'b0;
    end else if (gen_take) begin
      if (gen_split) begin
        gen_second_q <= 1'b1;
      end else begin
        gen_second_q  <= 1'b0;
        gen_channel_q <= gen_channel_last ? '0 : gen_channel_q + CHANNEL_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gen_take && gen_split) begin
      gen_second_addr_q <= {
        gen_addr[BEAT_ADDR_W-1:PAGE_W] + (BEAT_ADDR_W - PAGE_W)'(1), PAGE_W'(0)
      };
      gen_second_beats_q <= gen_total - BURST_BEATS_W'(gen_room);
      gen_second_first_q <= TILE_BEAT_W'(gen_room);
    end
    if (gen_take && !gen_split) begin
      gen_base_q <= gen_base + gen_channel_stride;
    end
  end

  // ==========================================================================
  // Header walker
  // ==========================================================================

  logic       [CHIRP_COUNT_W-1:0] hdr_chirps;
  logic       [             25:0] hdr_chirp_stride;
  logic       [             25:0] hdr_take_cube_base;
  logic                           hdr_active_q;
  logic       [       COPY_W-1:0] hdr_copy_q;
  logic       [      CHIRP_W-1:0] hdr_chirp_q;
  beat_addr_t                     hdr_addr_q;
  logic                           hdr_last;
  logic                           hdr_take;
  read_tag_t                      hdr_tag;

  assign hdr_chirps = job_run[hdr_copy_q].chirps;
  assign hdr_chirp_stride = job_run[hdr_copy_q].chirp_stride[31:6];
  assign hdr_take_cube_base = job_run[job_fetch_hdr_copy].cube_base[31:6];
  assign hdr_last = {2'b00, hdr_chirp_q} == hdr_chirps - CHIRP_COUNT_W'(1);
  assign fetch_job_hdr_ready = !hdr_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_active_q <= 1'b0;
      hdr_copy_q   <= '0;
      hdr_chirp_q  <= '0;
      hdr_addr_q   <= '0;
    end else if (job_fetch_hdr_valid && fetch_job_hdr_ready) begin
      hdr_active_q <= 1'b1;
      hdr_copy_q   <= job_fetch_hdr_copy;
      hdr_chirp_q  <= '0;
      hdr_addr_q   <= {hdr_take_cube_base, 1'b0};
    end else if (hdr_take) begin
      hdr_active_q <= !hdr_last;
      hdr_chirp_q  <= hdr_chirp_q + CHIRP_W'(1);
      hdr_addr_q   <= hdr_addr_q + {hdr_chirp_stride, 1'b0};
    end
  end

  always_comb begin
    hdr_tag        = '0;
    hdr_tag.header = 1'b1;
    hdr_tag.last   = hdr_last;
    hdr_tag.copy   = hdr_copy_q;
    hdr_tag.chirp  = hdr_chirp_q;
    hdr_tag.addr   = hdr_addr_q;
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================

  logic                                ar_load;
  logic                                ar_ready;
  ar_burst_t                           ar_in;
  ar_burst_t                           ar_out;
  logic                                tag_full;
  logic                                tag_empty;
  logic                                tag_pop;
  read_tag_t                           tag_push_data;
  read_tag_t                           tag_head;
  logic      [$clog2(TAG_DEPTH+1)-1:0] tag_count;

  // Tiles win, since a header pass only starts once the previous job's
  // tile reads are all issued
  assign ar_load = ar_ready && !tag_full && (gen_valid || hdr_active_q);
  assign gen_take = ar_load && gen_valid;
  assign hdr_take = ar_load && !gen_valid;
  assign tag_push_data = gen_valid ? gen_tag : hdr_tag;

  always_comb begin
    ar_in.addr     = tag_push_data.addr;
    ar_in.len      = gen_valid ? 8'(gen_beats - BURST_BEATS_W'(1)) : 8'd1;
    ar_in.job_last = gen_valid && gen_tag.last && gen_job_last;
  end

  // The port's ARREADY only loads the skid buffer's registers, whose ready
  // is a flop, so it reaches neither the walkers nor the queues
  hrs_skid #(
      .WIDTH($bits(ar_burst_t))
  ) ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_load),
      .in_ready (ar_ready),
      .in_data  (ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_araddr  = {ar_out.addr, 5'b00000};
  assign m_axi_arlen   = ar_out.len;
  assign m_axi_arid    = '0;
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = 4'b0000;
  assign m_axi_arprot  = 3'b000;

  hrs_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH($bits(read_tag_t))
  ) tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_push       (ar_load),
      .fifo_push_data  (tag_push_data),
      .fifo_full       (tag_full),
      .fifo_almost_full(unused_tag_almost_full),
      .fifo_pop        (tag_pop),
      .fifo_pop_data   (tag_head),
      .fifo_empty      (tag_empty),
      .fifo_count      (tag_count)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic                     r_take;
  logic                     r_beat_error;
  logic                     r_burst_error;
  logic [  TILE_BEAT_W-1:0] r_count_q;
  logic                     r_sticky_q;
  logic [FP_AXI_DATA_W-1:0] r_data;
  logic [FP_AXI_DATA_W-1:0] hdr_low_q;
  logic                     hdr_pass_last_q;
  logic                     tile_done_q;
  logic                     tile_done_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
    end
  end

  assign r_take        = m_axi_rvalid && m_axi_rready;
  assign r_beat_error  = m_axi_rresp != RESP_OKAY;
  assign r_burst_error = r_sticky_q || r_beat_error;
  assign r_data        = r_beat_error ? '0 : m_axi_rdata;
  assign tag_pop       = r_take && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_count_q  <= '0;
      r_sticky_q <= 1'b0;
    end else if (r_take) begin
      r_count_q  <= m_axi_rlast ? '0 : r_count_q + TILE_BEAT_W'(1);
      r_sticky_q <= !m_axi_rlast && r_burst_error;
    end
  end

  // Tile beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_turn_beat_valid <= 1'b0;
    end else begin
      fetch_turn_beat_valid <= r_take && !tag_head.header;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take && !tag_head.header) begin
      fetch_turn_beat.half    <= tag_head.half;
      fetch_turn_beat.copy    <= tag_head.copy;
      fetch_turn_beat.chirp   <= tag_head.chirp;
      fetch_turn_beat.channel <= tag_head.channel;
      fetch_turn_beat.beat    <= tag_head.beat + r_count_q;
      fetch_turn_beat.shift   <= tag_head.shift;
      fetch_turn_beat.error   <= r_burst_error;
      fetch_turn_beat_data    <= r_data;
    end
  end

  // Headers, handed over whole after their second beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_job_hdr_valid <= 1'b0;
      fetch_job_hdr_done  <= 1'b0;
    end else begin
      fetch_job_hdr_valid <= r_take && tag_head.header && m_axi_rlast;
      fetch_job_hdr_done  <= fetch_job_hdr_valid && hdr_pass_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take && tag_head.header && !m_axi_rlast) begin
      hdr_low_q <= r_data;
    end
    if (r_take && tag_head.header && m_axi_rlast) begin
      fetch_job_hdr_chirp <= tag_head.chirp;
      fetch_job_hdr_words <= {r_data, hdr_low_q};
      fetch_job_hdr_error <= r_burst_error;
      hdr_pass_last_q     <= tag_head.last;
    end
  end

  // Tile hand-over, one cycle after the tile's last beat. A tile without
  // reads goes once every burst of the tiles before it is in.
  assign empty_fire = empty_tile_q && chirp_empty && tag_empty && !tile_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_done_q           <= 1'b0;
      fetch_turn_tile_valid <= 1'b0;
    end else begin
      tile_done_q           <= tag_pop && !tag_head.header && tag_head.last;
      fetch_turn_tile_valid <= tile_done_q || empty_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_pop) begin
      tile_done_half_q <= tag_head.half;
    end
    if (tile_done_q) begin
      fetch_turn_tile_half <= tile_done_half_q;
      fetch_turn_tile      <= half_tile_q[tile_done_half_q];
    end else if (empty_fire) begin
      fetch_turn_tile_half <= walk_half_q;
      fetch_turn_tile      <= half_tile_q[walk_half_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_job_reads_done <= 1'b0;
    end else begin
      fetch_job_reads_done <= (m_axi_arvalid && m_axi_arready && ar_out.job_last) ||
          (empty_fire && half_tile_q[walk_half_q].last);
    end
  end

  // ==========================================================================
  // Read errors, once per burst
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_regs_err_valid <= 1'b0;
      fetch_regs_rresp     <= 1'b0;
      fetch_job_read_error <= 1'b0;
    end else begin
      fetch_regs_err_valid <= tag_pop && r_burst_error;
      fetch_regs_rresp     <= tag_pop && r_burst_error;
      fetch_job_read_error <= tag_pop && r_burst_error;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_pop && r_burst_error) begin
      fetch_regs_err.code       <= FERR_RRESP;
      fetch_regs_err.job        <= job_run[tag_head.copy].id;
      fetch_regs_err.detail     <= {tag_head.addr, 5'b00000};
      fetch_job_read_error_copy <= tag_head.copy;
    end
  end

  // Inputs and fields watched by the checker only
  logic unused_ok;
  assign unused_ok = ^{
    m_axi_rid, tag_count, tile_first_bin[1:0], unused_chirp_almost_full, unused_tag_almost_full
  };

endmodule

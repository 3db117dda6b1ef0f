// ----------------------------------------------------------------------------
// hrs_mit_repair.sv : burst queue, taper and interpolation of one lane
// ----------------------------------------------------------------------------

module hrs_mit_repair
  import hrs_pkg::*;
#(
    parameter int QUEUE_DEPTH = 12
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           be_en,
    input  logic                           rep_in_valid,
    input  logic                           rep_in_first,
    input  logic                           rep_in_last,
    input  hrs_cbuf_word_t                 rep_in_word,
    input  logic                           det_in_open,
    input  logic                           det_in_open_parity,
    input  logic             [INDEX_W-1:0] det_in_open_start,
    input  logic                           det_in_close,
    input  logic                           det_in_close_parity,
    input  logic             [INDEX_W-1:0] det_in_close_start,
    input  logic             [INDEX_W-1:0] det_in_close_end,
    input  logic                           det_in_close_interp,
    input  logic             [        1:0] det_in_close_anchor,
    input  hrs_cond_sample_t               det_in_close_left,
    input  hrs_cond_sample_t               det_in_close_right,
    output logic                           rep_out_full,
    output hrs_cbuf_word_t                 rep_out_word,
    output logic             [        7:0] rep_out_bursts
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int TAPER_LEN = 8;
  localparam int DIST_W = 4;
  localparam int INTERP_MAX = 96;
  localparam int ANCHOR_MAX = 8;
  localparam int SPAN_MAX = INTERP_MAX + ANCHOR_MAX;
  localparam int SPAN_W = 7;
  localparam int RECIP_FRAC = 24;
  localparam int LINE_FRAC = RECIP_FRAC + 1;
  localparam int W_RECIP = 24;
  localparam int W_DELTA = W_COND + 1;
  localparam int W_STEP = W_DELTA + W_RECIP;
  localparam int W_ACC = W_STEP + 1;
  localparam int W_GAIN = 16;
  localparam int W_PART = W_COND + 8;

  localparam logic [DIST_W-1:0] DIST_NONE = DIST_W'(TAPER_LEN + 1);

  // Raised-cosine taper, 0.5 (1 - cos(pi (j + 1) / 9)) in 2^-16
  localparam logic [W_GAIN-1:0] TAPER[TAPER_LEN] = '{
      16'd1976,
      16'd7666,
      16'd16384,
      16'd27078,
      16'd38458,
      16'd49152,
      16'd57870,
      16'd63560
  };

  // 2^24 / D rounded, for line spans D of 1 to INTERP_MAX + ANCHOR_MAX
  typedef logic [W_RECIP-1:0] recip_table_t[SPAN_MAX+1];

  function automatic recip_table_t recip_table();
    recip_table_t table_out;
    table_out[0] = '0;
    for (int span = 1; span <= SPAN_MAX; span++) begin
      table_out[span] = W_RECIP'(((64'd1 << (RECIP_FRAC + 1)) + 64'(span)) / (64'(span) * 2));
    end
    return table_out;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // The line's accumulator starts at lead, half an anchor ahead of the burst
  typedef struct packed {
    logic               parity;
    logic [INDEX_W-1:0] start;
    logic [INDEX_W-1:0] stop;
    logic               interp;
    logic [INDEX_W-1:0] lead;
    logic               single;
    hrs_cond_sample_t   left;
  } burst_t;

  // ==========================================================================
  // Burst queue
  // ==========================================================================

  burst_t                    queue_q   [QUEUE_DEPTH];
  logic signed [ W_STEP-1:0] step_i_q  [QUEUE_DEPTH];
  logic signed [ W_STEP-1:0] step_q_q  [QUEUE_DEPTH];
  logic        [  PTR_W-1:0] write_ptr;
  logic        [  PTR_W-1:0] read_ptr;
  logic        [COUNT_W-1:0] fill;
  logic                      push;
  logic                      pop;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return ptr == PTR_W'(QUEUE_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  burst_t close_burst;
  logic [INDEX_W-1:0] close_ahead;

  // Half the anchor length rounded up: 4, 2, 1 and 1 samples
  always_comb begin
    case (det_in_close_anchor)
      2'd0: close_ahead = INDEX_W'(4);
      2'd1: close_ahead = INDEX_W'(2);
      default: close_ahead = INDEX_W'(1);
    endcase
  end

  assign close_burst = '{
          parity: det_in_close_parity,
          start: det_in_close_start,
          stop: det_in_close_end,
          interp: det_in_close_interp,
          lead: det_in_close_start - close_ahead,
          single: det_in_close_anchor == 2'd3,
          left: det_in_close_left
      };

  assign push = be_en && det_in_close;
  assign rep_out_full = fill == COUNT_W'(QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      fill      <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      fill <= fill + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[write_ptr] <= close_burst;
    end
  end

  // ==========================================================================
  // Interpolation step, three stages after the push
  // ==========================================================================

  // The difference is split into a signed upper and an unsigned lower part
  // and the reciprocal into bytes, so that stage 2 holds small products
  localparam int DELTA_LOW = 9;
  localparam int DELTA_HIGH = W_DELTA - DELTA_LOW;
  localparam int RECIP_SLICES = W_RECIP / 8;
  localparam int W_SLICE = DELTA_HIGH + 9;

  logic                         step_valid_s1;
  logic                         step_valid_s2;
  logic                         step_valid_s3;
  logic        [     PTR_W-1:0] step_ptr_s1;
  logic        [     PTR_W-1:0] step_ptr_s2;
  logic        [     PTR_W-1:0] step_ptr_s3;
  logic signed [   W_DELTA-1:0] delta_s1      [2];
  // One reciprocal copy for each part and half, each for three products
  (* keep *)logic        [   W_RECIP-1:0] recip_s1      [2] [2];
  logic signed [   W_SLICE-1:0] part_s2       [2] [2] [RECIP_SLICES];
  logic signed [    W_STEP-1:0] step_s3       [2];
  logic        [    SPAN_W-1:0] close_span;
  logic        [   W_RECIP-1:0] close_recip;
  logic signed [DELTA_HIGH-1:0] delta_high    [2];
  logic signed [   DELTA_LOW:0] delta_low     [2];
  logic signed [    W_STEP-1:0] step_sum      [2];

  // The line spans the burst and half an anchor on each side
  assign close_span = SPAN_W'(det_in_close_end - det_in_close_start + 1'b1)
      + SPAN_W'(ANCHOR_MAX >> det_in_close_anchor);
  assign close_recip = close_span <= SPAN_W'(SPAN_MAX) ? RECIP[close_span] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
      step_valid_s2 <= 1'b0;
      step_valid_s3 <= 1'b0;
    end else if (be_en) begin
      step_valid_s1 <= det_in_close && det_in_close_interp;
      step_valid_s2 <= step_valid_s1;
      step_valid_s3 <= step_valid_s2;
    end
  end

  // Step join
  always_comb begin
    for (int part = 0; part < 2; part++) begin
      delta_high[part] = delta_s1[part][W_DELTA-1:DELTA_LOW];
      delta_low[part]  = {1'b0, delta_s1[part][DELTA_LOW-1:0]};
      step_sum[part]   = '0;
      for (int slice = 0; slice < RECIP_SLICES; slice++) begin
        step_sum[part] = step_sum[part] + (W_STEP'(part_s2[part][0][slice]) <<< (8 * slice))
            + (W_STEP'(part_s2[part][1][slice]) <<< (8 * slice + DELTA_LOW));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      step_ptr_s1 <= write_ptr;
      step_ptr_s2 <= step_ptr_s1;
      step_ptr_s3 <= step_ptr_s2;
      delta_s1[0] <= W_DELTA'(det_in_close_right.i) - W_DELTA'(det_in_close_left.i);
      delta_s1[1] <= W_DELTA'(det_in_close_right.q) - W_DELTA'(det_in_close_left.q);
      for (int part = 0; part < 2; part++) begin
        recip_s1[part][0] <= close_recip;
        recip_s1[part][1] <= close_recip;
        for (int slice = 0; slice < RECIP_SLICES; slice++) begin
          part_s2[part][0][slice] <= W_SLICE'(delta_low[part]) * $signed(
              {1'b0, recip_s1[part][0][8*slice+:8]}
          );
          part_s2[part][1][slice] <= W_SLICE'(delta_high[part]) * $signed(
              {1'b0, recip_s1[part][1][8*slice+:8]}
          );
        end
        step_s3[part] <= step_sum[part];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (be_en && step_valid_s3) begin
      step_i_q[step_ptr_s3] <= step_s3[0];
      step_q_q[step_ptr_s3] <= step_s3[1];
    end
  end

  // ==========================================================================
  // Stage 1: position against the head burst
  // ==========================================================================

  logic                 parity_q;
  logic                 block_parity;
  logic   [INDEX_W-1:0] index_q;
  logic   [INDEX_W-1:0] index;
  logic   [ DIST_W-1:0] back_q;
  logic   [ DIST_W-1:0] back;
  logic   [        7:0] count_q;
  logic   [        7:0] count_eff;
  logic   [        7:0] count_next;

  // verilator lint_off UNUSEDSIGNAL
  // The head and its copy for the line share one record, each reads only part
  burst_t               head;
  // verilator lint_on UNUSEDSIGNAL
  logic                 head_valid;
  logic                 head_queued;
  logic                 in_burst;
  logic                 zero;
  logic                 interp;
  logic   [INDEX_W-1:0] ahead;
  logic   [ DIST_W-1:0] forward;
  logic   [ DIST_W-1:0] distance;

  assign block_parity = rep_in_first ? !parity_q : parity_q;
  assign index = rep_in_first ? '0 : index_q;
  assign back = rep_in_first ? DIST_NONE : back_q;
  assign count_eff = rep_in_first ? '0 : count_q;

  // Head: the oldest queued burst, else the detector's newest burst
  always_comb begin
    head = queue_q[read_ptr];
    head_queued = fill != '0;
    head_valid = head_queued && head.parity == block_parity;
    // A burst closed in the last enabled cycle is pushed at the end of this
    // one, so it stands as the head meanwhile.
    if (!head_queued && det_in_close) begin
      head = close_burst;
      head_valid = det_in_close_parity == block_parity;
    end else if (!head_queued) begin
      head = '{
          parity: det_in_open_parity,
          start: det_in_open_start,
          stop: '1,
          interp: 1'b0,
          lead: '0,
          single: 1'b0,
          left: '0
      };
      head_valid = det_in_open && det_in_open_parity == block_parity;
    end
  end

  assign in_burst = head_valid && index >= head.start;
  assign zero = in_burst && !head.interp;
  assign interp = in_burst && head.interp;
  assign ahead = head.start - index;
  assign forward = (head_valid && !head.interp && !in_burst && ahead <= INDEX_W'(TAPER_LEN))
      ? DIST_W'(ahead) : DIST_NONE;
  assign distance = back < forward ? back : forward;
  assign pop = be_en && rep_in_valid && head_queued && head_valid && index == head.stop;
  assign count_next = (pop && count_eff != 8'hFF) ? count_eff + 1'b1 : count_eff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      index_q  <= '0;
      back_q   <= DIST_NONE;
      count_q  <= '0;
    end else if (be_en && rep_in_valid) begin
      parity_q <= block_parity;
      index_q  <= index + 1'b1;
      back_q   <= zero ? DIST_W'(1) : (back == DIST_NONE ? DIST_NONE : back + 1'b1);
      count_q  <= count_next;
    end
  end

  // Interpolation accumulator, on the line at half-sample steps from the
  // left anchor's centre. It runs from copies of the head burst and its step,
  // loaded one cycle ahead, to keep the queue read out of the adder path.
  // The copies trail a push into an empty queue by one cycle, which is
  // harmless because the line starts at least 13 samples after the push.
  // verilator lint_off UNUSEDSIGNAL
  burst_t                  line_burst;
  // verilator lint_on UNUSEDSIGNAL
  logic                    line_valid;
  logic signed [W_ACC-1:0] line_step_i;
  logic signed [W_ACC-1:0] line_step_q;
  logic        [PTR_W-1:0] line_ptr;
  logic                    line_run;
  logic                    line_lead;
  logic signed [W_ACC-1:0] acc_i;
  logic signed [W_ACC-1:0] acc_q;

  assign line_ptr = pop ? next_ptr(read_ptr) : read_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else if (be_en) begin
      line_valid <= fill + COUNT_W'(push) - COUNT_W'(pop) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      line_burst  <= queue_q[line_ptr];
      line_step_i <= W_ACC'(step_i_q[line_ptr]);
      line_step_q <= W_ACC'(step_q_q[line_ptr]);
    end
  end

  assign line_run = line_valid && line_burst.interp && line_burst.parity == block_parity
      && index >= line_burst.lead;
  assign line_lead = index == line_burst.lead;

  always_ff @(posedge clk) begin
    if (be_en && rep_in_valid && line_run) begin
      if (line_lead) begin
        acc_i <= (W_ACC'(line_burst.left.i) <<< LINE_FRAC)
            + (line_burst.single ? W_ACC'(0) : line_step_i);
        acc_q <= (W_ACC'(line_burst.left.q) <<< LINE_FRAC)
            + (line_burst.single ? W_ACC'(0) : line_step_q);
      end else begin
        acc_i <= acc_i + (line_step_i <<< 1);
        acc_q <= acc_q + (line_step_q <<< 1);
      end
    end
  end

  // ==========================================================================
  // Stages 2 to 4: value select and taper product
  // ==========================================================================

  hrs_cbuf_word_t              word_s2;
  logic                        zero_s2;
  logic                        interp_s2;
  logic           [DIST_W-1:0] distance_s2;
  logic                        last_s2;
  logic           [       7:0] count_s2;

  always_ff @(posedge clk) begin
    if (be_en) begin
      word_s2     <= rep_in_word;
      zero_s2     <= zero;
      interp_s2   <= interp;
      distance_s2 <= distance;
      last_s2     <= rep_in_last;
      count_s2    <= count_next;
    end
  end

  function automatic logic signed [W_COND-1:0] interp_value(input logic signed [W_ACC-1:0] acc);
    logic signed [W_ACC-LINE_FRAC:0] rounded;
    rounded = (W_ACC - LINE_FRAC + 1)'((acc + (W_ACC'(1) <<< (LINE_FRAC - 1))) >>> LINE_FRAC);
    if (rounded > (W_ACC - LINE_FRAC + 1)'(2 ** (W_COND - 1) - 1)) begin
      return W_COND'(2 ** (W_COND - 1) - 1);
    end else if (rounded < -(W_ACC - LINE_FRAC + 1)'(2 ** (W_COND - 1))) begin
      return W_COND'(-(2 ** (W_COND - 1)));
    end
    return W_COND'(rounded);
  endfunction

  hrs_cbuf_word_t              word_s3;
  logic                        zero_s3;
  logic                        taper_s3;
  // One gain copy for each part, so that each drives half of the products
  (* keep *)logic           [W_GAIN-1:0] gain_i_s3;
  (* keep *)logic           [W_GAIN-1:0] gain_q_s3;
  logic                        last_s3;
  logic           [       7:0] count_s3;

  always_ff @(posedge clk) begin
    if (be_en) begin
      word_s3.clip <= word_s2.clip;
      word_s3.i    <= interp_s2 ? interp_value(acc_i) : word_s2.i;
      word_s3.q    <= interp_s2 ? interp_value(acc_q) : word_s2.q;
      zero_s3      <= zero_s2;
      taper_s3     <= distance_s2 <= DIST_W'(TAPER_LEN);
      gain_i_s3    <= distance_s2 <= DIST_W'(TAPER_LEN) ? TAPER[3'(distance_s2-1'b1)] : '0;
      gain_q_s3    <= distance_s2 <= DIST_W'(TAPER_LEN) ? TAPER[3'(distance_s2-1'b1)] : '0;
      last_s3      <= last_s2;
      count_s3     <= count_s2;
    end
  end

  hrs_cbuf_word_t              word_s4;
  logic                        zero_s4;
  logic                        taper_s4;
  logic signed    [W_PART-1:0] part_low_s4 [2];
  logic signed    [W_PART-1:0] part_high_s4[2];
  logic                        last_s4;
  logic           [       7:0] count_s4;

  always_ff @(posedge clk) begin
    if (be_en) begin
      word_s4         <= word_s3;
      zero_s4         <= zero_s3;
      taper_s4        <= taper_s3;
      part_low_s4[0]  <= W_PART'(word_s3.i) * $signed({1'b0, gain_i_s3[7:0]});
      part_low_s4[1]  <= W_PART'(word_s3.q) * $signed({1'b0, gain_q_s3[7:0]});
      part_high_s4[0] <= W_PART'(word_s3.i) * $signed({1'b0, gain_i_s3[15:8]});
      part_high_s4[1] <= W_PART'(word_s3.q) * $signed({1'b0, gain_q_s3[15:8]});
      last_s4         <= last_s3;
      count_s4        <= count_s3;
    end
  end

  // ==========================================================================
  // Stage 5: rounding and output
  // ==========================================================================

  localparam int W_FULL = W_COND + W_GAIN + 1;

  logic signed [W_FULL-1:0] tapered[2];

  for (genvar part = 0; part < 2; part++) begin : g_part
    assign tapered[part] = (W_FULL'(part_high_s4[part]) <<< 8) + W_FULL'(part_low_s4[part])
        + W_FULL'(1 << (W_GAIN - 1));
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      rep_out_word.clip <= word_s4.clip;
      if (zero_s4) begin
        rep_out_word.i <= '0;
        rep_out_word.q <= '0;
      end else if (taper_s4) begin
        rep_out_word.i <= W_COND'(tapered[0] >>> W_GAIN);
        rep_out_word.q <= W_COND'(tapered[1] >>> W_GAIN);
      end else begin
        rep_out_word.i <= word_s4.i;
        rep_out_word.q <= word_s4.q;
      end
      rep_out_bursts <= last_s4 ? count_s4 : '0;
    end
  end

endmodule

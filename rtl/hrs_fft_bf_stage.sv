// ----------------------------------------------------------------------------
// hrs_fft_bf_stage.sv : delay-feedback butterfly stage, all lanes
// ----------------------------------------------------------------------------

module hrs_fft_bf_stage #(
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11,
    parameter int LOG2_NMIN = hrs_pkg::MIN_LOG2N,
    parameter int SPAN_LOG2 = 0,
    parameter int WIDTH = 22,
    parameter int SIZE_W = 2,
    parameter bit ROTATE_J = 1'b0,
    parameter bit INVERSE = 1'b0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               be_en,
    input  logic                               stage_in_valid,
    input  logic                               stage_in_first,
    input  logic [ SIZE_W-1:0]                 stage_in_size,
    input  logic [N_LANES-1:0][1:0][WIDTH-1:0] stage_in_data,
    output logic                               stage_out_valid,
    output logic                               stage_out_first,
    output logic [ SIZE_W-1:0]                 stage_out_size,
    output logic [N_LANES-1:0][1:0][  WIDTH:0] stage_out_data
);

  localparam int SPAN = 1 << SPAN_LOG2;
  localparam int POS_W = LOG2_NMAX + 1;
  localparam int W_SUM = WIDTH + 1;
  localparam int TAG_W = SIZE_W + 2;
  // Smallest size code whose blocks are longer than the span and so run the
  // butterfly here. Shorter blocks pass through as a delay.
  localparam int ACTIVE_SIZE = SPAN_LOG2 + 1 - LOG2_NMIN;
  localparam int IDX_I = 0;
  localparam int IDX_Q = 1;

  logic [  POS_W-1:0]                 pos_count_q;
  logic [  POS_W-1:0]                 pos_now;
  logic                               active;
  logic                               phase;
  logic [N_LANES-1:0][1:0][W_SUM-1:0] feedback_out;
  logic [N_LANES-1:0][1:0][W_SUM-1:0] feedback_in;
  logic [N_LANES-1:0][1:0][W_SUM-1:0] delay_in;
  logic [N_LANES-1:0][1:0][W_SUM-1:0] sum;
  logic [  TAG_W-1:0]                 tag_out;

  // ==========================================================================
  // Position in the block
  // ==========================================================================

  assign pos_now = stage_in_first ? '0 : pos_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_count_q <= '0;
    end else if (be_en) begin
      pos_count_q <= pos_now + POS_W'(1);
    end
  end

  // Second half of each 2*SPAN group runs the butterfly. A sample that is
  // not valid or whose block passes through keeps the fill path, so the
  // delay hands back exactly what it was given one span earlier.
  if (ACTIVE_SIZE <= 0) begin : g_all_sizes
    assign active = stage_in_valid;
  end else begin : g_large_sizes
    assign active = stage_in_valid && int'(stage_in_size) >= ACTIVE_SIZE;
  end

  assign phase = active && pos_now[SPAN_LOG2];

  // ==========================================================================
  // Butterfly
  // ==========================================================================

  // Both the plain and the -j (+j) sums and differences are formed, so that
  // the position bits, which reach every bit of the stage, choose only among
  // finished sums and never feed a carry chain.
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    logic signed [W_SUM-1:0] a_i;
    logic signed [W_SUM-1:0] a_q;
    logic signed [W_SUM-1:0] b_i;
    logic signed [W_SUM-1:0] b_q;
    logic signed [W_SUM-1:0] sum_i;
    logic signed [W_SUM-1:0] sum_q;
    logic signed [W_SUM-1:0] diff_i;
    logic signed [W_SUM-1:0] diff_q;

    assign a_i = feedback_out[lane][IDX_I];
    assign a_q = feedback_out[lane][IDX_Q];
    assign b_i = W_SUM'(signed'(stage_in_data[lane][IDX_I]));
    assign b_q = W_SUM'(signed'(stage_in_data[lane][IDX_Q]));

    if (ROTATE_J) begin : g_rotate
      logic rotate;
      // Synthesis shared one adder between the plain and the turned operands
      // behind a choice, which put the position bits ahead of the carry
      // chain again. The sums are kept as nets to hold them apart.
      (* keep *) logic signed [W_SUM-1:0] plain_sum_i;
      (* keep *) logic signed [W_SUM-1:0] plain_sum_q;
      (* keep *) logic signed [W_SUM-1:0] plain_diff_i;
      (* keep *) logic signed [W_SUM-1:0] plain_diff_q;
      (* keep *) logic signed [W_SUM-1:0] cross_sum_i;
      (* keep *) logic signed [W_SUM-1:0] cross_sum_q;
      (* keep *) logic signed [W_SUM-1:0] cross_diff_i;
      (* keep *) logic signed [W_SUM-1:0] cross_diff_q;

      // Second half of each 4*SPAN group is turned by -j (+j)
      assign rotate = pos_now[SPAN_LOG2+1];

      assign plain_sum_i = a_i + b_i;
      assign plain_sum_q = a_q + b_q;
      assign plain_diff_i = a_i - b_i;
      assign plain_diff_q = a_q - b_q;
      assign cross_sum_i = a_i + b_q;
      assign cross_sum_q = a_q + b_i;
      assign cross_diff_i = a_i - b_q;
      assign cross_diff_q = a_q - b_i;

      // a + (-j b) forward, a + (+j b) inverse
      assign sum_i = !rotate ? plain_sum_i : INVERSE ? cross_diff_i : cross_sum_i;
      assign sum_q = !rotate ? plain_sum_q : INVERSE ? cross_sum_q : cross_diff_q;
      assign diff_i = !rotate ? plain_diff_i : INVERSE ? cross_sum_i : cross_diff_i;
      assign diff_q = !rotate ? plain_diff_q : INVERSE ? cross_diff_q : cross_sum_q;
    end else begin : g_plain
      assign sum_i  = a_i + b_i;
      assign sum_q  = a_q + b_q;
      assign diff_i = a_i - b_i;
      assign diff_q = a_q - b_q;
    end

    assign sum[lane][IDX_I] = sum_i;
    assign sum[lane][IDX_Q] = sum_q;

    assign feedback_in[lane][IDX_I] = phase ? diff_i : b_i;
    assign feedback_in[lane][IDX_Q] = phase ? diff_q : b_q;
  end

  // ==========================================================================
  // Feedback delay, data and tags
  // ==========================================================================

  // In the span-1 stage the delay register is also the first operand, and
  // synthesis moved the enable into the operands, which put be_en ahead of
  // the carry chain. The delay input is kept as a net there to avoid it.
  if (SPAN == 1) begin : g_kept_input
    (* keep *) logic [N_LANES-1:0][1:0][W_SUM-1:0] kept;
    assign kept     = feedback_in;
    assign delay_in = kept;
  end else begin : g_input
    assign delay_in = feedback_in;
  end

  // The tags written are always those of the input sample, because the
  // difference stored in the second half leaves one span later in the
  // position of the sample that entered with it.
  hrs_fft_delay #(
      .DEPTH(SPAN),
      .WIDTH(N_LANES * 2 * W_SUM),
      .TAG_W(TAG_W)
  ) u_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .be_en         (be_en),
      .delay_in_data (delay_in),
      .delay_in_tag  ({stage_in_size, stage_in_first, stage_in_valid}),
      .delay_out_data(feedback_out),
      .delay_out_tag (tag_out)
  );

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (be_en) begin
      stage_out_data <= phase ? sum : feedback_out;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_out_valid <= 1'b0;
      stage_out_first <= 1'b0;
      stage_out_size  <= '0;
    end else if (be_en) begin
      {stage_out_size, stage_out_first, stage_out_valid} <= tag_out;
    end
  end

endmodule

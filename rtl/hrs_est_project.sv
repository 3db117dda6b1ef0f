// ----------------------------------------------------------------------------
// hrs_est_project.sv : basis projection and energy accumulators
// ----------------------------------------------------------------------------

module hrs_est_project #(
    parameter int LOG2_NMAX = 11
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Residuals from the reference extractor
    input  logic                              ref_est_valid,
    input  logic        [LOG2_NMAX-1:0]       ref_est_index,
    input  logic signed [         31:0]       ref_est_residual,
    input  logic                              ref_est_done,
    // The valid, index and done of the next cycle
    input  logic                              ref_est_early_valid,
    input  logic        [LOG2_NMAX-1:0]       ref_est_early_index,
    input  logic                              ref_est_early_done,
    // Basis bank of the filling chirp and of the one after it, whether each
    // was given a buffer at its open, and whether the filling chirp's close
    // flags condemn it
    input  logic                              queue_proj_bank,
    input  logic                              queue_proj_bank_next,
    input  logic                              queue_proj_projected,
    input  logic                              queue_proj_projected_next,
    input  logic                              queue_proj_discard,
    // Banks and projected marks of the two head chirps in the next cycle
    input  logic        [          1:0]       queue_proj_bank_early,
    input  logic        [          1:0]       queue_proj_projected_early,
    // Basis table
    output logic                              proj_basis_rd_en,
    output logic                              proj_basis_rd_bank,
    // The same read one cycle ahead, which the tables register
    output logic                              proj_basis_early_en,
    output logic                              proj_basis_early_bank,
    output logic        [LOG2_NMAX-1:0]       proj_basis_early_addr,
    input  logic signed [          7:0][17:0] tables_proj_basis,
    // Closed buffers and their read port
    output logic        [          1:0]       proj_dec_closed,
    input  logic                              dec_proj_read_buffer,
    input  logic        [          3:0]       dec_proj_read_row,
    output logic signed [         63:0]       proj_dec_read_value,
    input  logic                              dec_proj_release,
    input  logic                              dec_proj_release_buffer,
    output logic                              proj_fill_buffer
);

  localparam int N_BUFFERS = 2;
  localparam int N_BASIS = 8;
  localparam int N_ACC = N_BASIS + 1;
  localparam int ENERGY = N_BASIS;
  localparam int HALF_W = 32;
  localparam int PRODUCT_W = 50;
  localparam int SQUARE_W = 48;
  localparam int LEVEL_W = 24;
  localparam int LEVEL_SHIFT = 8;

  // ==========================================================================
  // Stage s0: chirp of the sample, basis read
  // ==========================================================================

  // A residual in the cycle of a chirp end belongs to the closing chirp,
  // unless it is sample 0, which only the next chirp can have there.
  // Only projected chirps take a buffer and accumulate. A condemned chirp's
  // buffer is cleared at its end instead of closed, and the fill pointer
  // stays on it for the next projected chirp.
  logic                      to_next;
  logic                      fill_q;
  logic                      fill_next;
  logic                      sample_projected;
  logic                      sample_add;
  logic                      sample_buffer;
  logic                      close_buffer;
  logic                      drop_buffer;
  logic signed [  LEVEL_W:0] level_wide;
  logic signed [LEVEL_W-1:0] level;

  assign to_next = ref_est_done && ref_est_valid && ref_est_index == '0;
  assign close_buffer = ref_est_done && queue_proj_projected && !queue_proj_discard;
  assign drop_buffer = ref_est_done && queue_proj_projected && queue_proj_discard;
  assign fill_next = close_buffer ? ~fill_q : fill_q;
  assign sample_projected = to_next ? queue_proj_projected_next : queue_proj_projected;
  assign sample_add = ref_est_valid && sample_projected;
  assign sample_buffer = to_next ? fill_next : fill_q;

  assign proj_basis_rd_en = sample_add;
  assign proj_basis_rd_bank = to_next ? queue_proj_bank_next : queue_proj_bank;

  // The read of the next cycle, from the extractor's values of that cycle and
  // the chirp queue as it will be then. The tables register it, so that the
  // RAM pins leave registers and the read takes the same cycle as above.
  logic to_next_early;

  assign to_next_early = ref_est_early_done && ref_est_early_valid && ref_est_early_index == '0;
  assign proj_basis_early_en = ref_est_early_valid &&
      (to_next_early ? queue_proj_projected_early[1] : queue_proj_projected_early[0]);
  assign proj_basis_early_bank = to_next_early ? queue_proj_bank_early[1]
                                               : queue_proj_bank_early[0];
  assign proj_basis_early_addr = ref_est_early_index;

  // Energy input, rnd(r, 8) saturated to 24 bits
  assign level_wide = (LEVEL_W + 1)'((33'(ref_est_residual) + 33'(2 ** (LEVEL_SHIFT - 1)))
                                     >>> LEVEL_SHIFT);
  always_comb begin
    if (level_wide > (LEVEL_W + 1)'(2 ** (LEVEL_W - 1) - 1)) begin
      level = LEVEL_W'(2 ** (LEVEL_W - 1) - 1);
    end else if (level_wide < -(LEVEL_W + 1)'(2 ** (LEVEL_W - 1) - 1)) begin
      level = -LEVEL_W'(2 ** (LEVEL_W - 1) - 1);
    end else begin
      level = LEVEL_W'(level_wide);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
    end else if (close_buffer) begin
      fill_q <= ~fill_q;
    end
  end

  assign proj_fill_buffer = fill_q;

  // ==========================================================================
  // Stage s1: basis word arrives
  // ==========================================================================

  logic                      valid_s1;
  logic                      buffer_s1;
  logic                      fresh_s1;
  logic                      done_s1;
  logic                      drop_s1;
  logic                      done_buffer_s1;
  logic signed [       31:0] residual_s1;
  logic signed [LEVEL_W-1:0] level_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1       <= 1'b0;
      buffer_s1      <= 1'b0;
      fresh_s1       <= 1'b0;
      done_s1        <= 1'b0;
      drop_s1        <= 1'b0;
      done_buffer_s1 <= 1'b0;
      residual_s1    <= '0;
      level_s1       <= '0;
    end else begin
      valid_s1 <= sample_add;
      done_s1  <= close_buffer;
      drop_s1  <= drop_buffer;
      if (sample_add) begin
        buffer_s1   <= sample_buffer;
        fresh_s1    <= to_next;
        residual_s1 <= ref_est_residual;
        level_s1    <= level;
      end
      if (close_buffer || drop_buffer) begin
        done_buffer_s1 <= fill_q;
      end
    end
  end

  // ==========================================================================
  // Stage s2: basis word registered
  // ==========================================================================

  // The basis word leaves a flop before the multipliers, because the RAM's
  // output select and the bank select left no room for the first partial
  // products in the same cycle.
  logic signed [        7:0][17:0] basis_s2;
  logic                            valid_s2;
  logic                            buffer_s2;
  logic                            fresh_s2;
  logic                            done_s2;
  logic                            drop_s2;
  logic                            done_buffer_s2;
  logic signed [       31:0]       residual_s2;
  logic signed [LEVEL_W-1:0]       level_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      basis_s2       <= '0;
      valid_s2       <= 1'b0;
      buffer_s2      <= 1'b0;
      fresh_s2       <= 1'b0;
      done_s2        <= 1'b0;
      drop_s2        <= 1'b0;
      done_buffer_s2 <= 1'b0;
      residual_s2    <= '0;
      level_s2       <= '0;
    end else begin
      valid_s2       <= valid_s1;
      buffer_s2      <= buffer_s1;
      fresh_s2       <= fresh_s1;
      done_s2        <= done_s1;
      drop_s2        <= drop_s1;
      done_buffer_s2 <= done_buffer_s1;
      if (valid_s1) begin
        basis_s2    <= tables_proj_basis;
        residual_s2 <= residual_s1;
        level_s2    <= level_s1;
      end
    end
  end

  // ==========================================================================
  // Stages s3 to s5: products
  // ==========================================================================

  logic signed [PRODUCT_W-1:0] product_s5[N_BASIS];
  logic signed [ SQUARE_W-1:0] square_s5;

  for (genvar k = 0; k < N_BASIS; k++) begin : g_basis_mult
    hrs_est_mult #(
        .A_W(32),
        .B_W(18)
    ) u_mult (
        .clk         (clk),
        .rst_n       (rst_n),
        .mult_en     (1'b1),
        .mult_a      (residual_s2),
        .mult_b      (basis_s2[k]),
        .mult_product(product_s5[k])
    );
  end

  hrs_est_mult #(
      .A_W(LEVEL_W),
      .B_W(LEVEL_W)
  ) u_square (
      .clk         (clk),
      .rst_n       (rst_n),
      .mult_en     (1'b1),
      .mult_a      (level_s2),
      .mult_b      (level_s2),
      .mult_product(square_s5)
  );

  // Control, matched to the multipliers
  typedef struct packed {
    logic valid;
    logic buffer;
    logic fresh;
    logic done;
    logic drop;
    logic done_buffer;
  } control_t;

  control_t control_s2;
  control_t control_s3;
  control_t control_s4;
  control_t control_s5;
  logic     valid_s5;
  logic     buffer_s5;
  logic     fresh_s5;
  logic     done_s5;
  logic     drop_s5;
  logic     done_buffer_s5;

  always_comb begin
    control_s2             = '0;
    control_s2.valid       = valid_s2;
    control_s2.buffer      = buffer_s2;
    control_s2.fresh       = fresh_s2;
    control_s2.done        = done_s2;
    control_s2.drop        = drop_s2;
    control_s2.done_buffer = done_buffer_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s3 <= '0;
      control_s4 <= '0;
      control_s5 <= '0;
    end else begin
      control_s3 <= control_s2;
      control_s4 <= control_s3;
      control_s5 <= control_s4;
    end
  end

  assign valid_s5       = control_s5.valid;
  assign buffer_s5      = control_s5.buffer;
  assign fresh_s5       = control_s5.fresh;
  assign done_s5        = control_s5.done;
  assign drop_s5        = control_s5.drop;
  assign done_buffer_s5 = control_s5.done_buffer;

  // ==========================================================================
  // Stage s5: split accumulators
  // ==========================================================================

  // Each accumulator is a low half with its carry and a high half that takes
  // the carry one sample later, so no add is wider than 33 bits. A reader
  // adds the pending carry into the high half.
  logic        [N_BUFFERS-1:0][N_ACC-1:0][HALF_W-1:0] acc_low_q;
  logic        [N_BUFFERS-1:0][N_ACC-1:0][HALF_W-1:0] acc_high_q;
  logic        [N_BUFFERS-1:0][N_ACC-1:0]             acc_carry_q;
  logic        [N_BUFFERS-1:0]                        closed_q;
  logic signed [    N_ACC-1:0][     63:0]             addend;

  always_comb begin
    for (int k = 0; k < N_BASIS; k++) begin
      addend[k] = 64'(product_s5[k]);
    end
    addend[ENERGY] = 64'($unsigned(square_s5));
  end

  for (genvar b = 0; b < N_BUFFERS; b++) begin : g_buffer
    logic drop;
    logic clear;
    logic add;

    // A dropped buffer keeps only a first sample of the next chirp that
    // arrives in the same cycle, never the last sample of its own chirp
    assign drop  = drop_s5 && done_buffer_s5 == b[0];
    assign clear = (dec_proj_release && dec_proj_release_buffer == b[0]) || drop;
    assign add   = valid_s5 && buffer_s5 == b[0] && !(drop && !fresh_s5);

    for (genvar k = 0; k < N_ACC; k++) begin : g_acc
      logic [HALF_W-1:0] low_base;
      logic [HALF_W-1:0] high_base;
      logic              carry_base;
      logic [  HALF_W:0] low_sum;

      assign low_base   = clear ? '0 : acc_low_q[b][k];
      assign high_base  = clear ? '0 : acc_high_q[b][k];
      assign carry_base = clear ? 1'b0 : acc_carry_q[b][k];
      assign low_sum    = {1'b0, low_base} + {1'b0, addend[k][HALF_W-1:0]};

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_low_q[b][k]   <= '0;
          acc_high_q[b][k]  <= '0;
          acc_carry_q[b][k] <= 1'b0;
        end else if (add) begin
          acc_low_q[b][k]   <= low_sum[HALF_W-1:0];
          acc_carry_q[b][k] <= low_sum[HALF_W];
          acc_high_q[b][k]  <= high_base + addend[k][63:HALF_W] + HALF_W'(carry_base);
        end else if (clear) begin
          acc_low_q[b][k]   <= '0;
          acc_high_q[b][k]  <= '0;
          acc_carry_q[b][k] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        closed_q[b] <= 1'b0;
      end else if (done_s5 && done_buffer_s5 == b[0]) begin
        closed_q[b] <= 1'b1;
      end else if (clear) begin
        closed_q[b] <= 1'b0;
      end
    end
  end

  assign proj_dec_closed = closed_q;

  // ==========================================================================
  // Read port
  // ==========================================================================

  logic [HALF_W-1:0] read_low;
  logic [HALF_W-1:0] read_high;
  logic              read_carry;
  logic [       3:0] read_row;

  assign read_row = dec_proj_read_row < 4'(N_ACC) ? dec_proj_read_row : 4'(ENERGY);
  assign read_low = acc_low_q[dec_proj_read_buffer][read_row];
  assign read_high = acc_high_q[dec_proj_read_buffer][read_row];
  assign read_carry = acc_carry_q[dec_proj_read_buffer][read_row];

  assign proj_dec_read_value = {read_high + HALF_W'(read_carry), read_low};

endmodule

// ----------------------------------------------------------------------------
// hrs_est_coef.sv : phase coefficients E from the applied fit
// ----------------------------------------------------------------------------

module hrs_est_coef
  import hrs_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     dec_coef_start,
    input  logic        [ 2:0]       dec_coef_order,
    input  logic                     dec_coef_bank,
    input  logic signed [31:0]       dec_coef_scale,
    input  logic signed [ 6:0][31:0] dec_coef_applied,
    output logic                     coef_matrix_rd_en,
    output logic                     coef_matrix_rd_bank,
    output logic        [ 6:0]       coef_matrix_rd_addr,
    input  logic        [17:0]       tables_coef_matrix,
    output logic                     coef_dec_done,
    output hrs_coef_t                coef_dec_value
);

  localparam int VALUE_W = 32;
  localparam int MATRIX_W = 18;
  localparam int PRODUCT_W = 64;
  localparam int ROW_W = 56;
  localparam int ROW_HALF_W = ROW_W / 2;
  localparam int SCALE_FRAC = 16;
  localparam int SHIFT_W = 6;
  localparam int WIDE_W = ROW_W + 1 + 32;
  localparam int COUNT_W = 4;
  localparam int GAP_CYCLES = 4;
  localparam int DRAIN_CYCLES = 11;
  localparam int PRODUCT_STAGE = 6;
  localparam logic signed [VALUE_W-1:0] VALUE_MAX = VALUE_W'(32'h7FFF_FFFF);
  localparam logic signed [W_FD-1:0] FD_MAX = W_FD'(48'h7FFF_FFFF_FFFF);

  typedef enum logic [2:0] {
    C_IDLE   = 3'd0,
    C_SCALE  = 3'd1,
    C_GAP    = 3'd2,
    C_MATRIX = 3'd3,
    C_DRAIN  = 3'd4
  } state_e;

  typedef enum logic [1:0] {
    OP_NONE   = 2'd0,
    OP_SCALE  = 2'd1,
    OP_MATRIX = 2'd2
  } op_e;

  typedef struct packed {
    op_e        op;
    logic [3:0] row;
    logic [2:0] column;
    logic       first;
    logic       last;
  } tag_t;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  state_e               state_q;
  logic   [        2:0] order_q;
  logic                 bank_q;
  logic   [COUNT_W-1:0] count_q;
  logic   [        3:0] row_q;
  logic   [        2:0] column_q;
  logic   [        3:0] last_row;

  assign last_row = 4'(order_q) + 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= C_IDLE;
      order_q  <= 3'd1;
      bank_q   <= 1'b0;
      count_q  <= '0;
      row_q    <= '0;
      column_q <= '0;
    end else begin
      unique case (state_q)
        C_IDLE: begin
          if (dec_coef_start) begin
            state_q <= C_SCALE;
            order_q <= dec_coef_order;
            bank_q  <= dec_coef_bank;
            count_q <= '0;
          end
        end
        C_SCALE: begin
          count_q <= count_q + 1'b1;
          if (count_q == COUNT_W'(order_q - 3'd1)) begin
            state_q <= C_GAP;
            count_q <= COUNT_W'(GAP_CYCLES - 1);
          end
        end
        C_GAP: begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q  <= C_MATRIX;
            row_q    <= '0;
            column_q <= '0;
          end
        end
        C_MATRIX: begin
          if (column_q == order_q) begin
            column_q <= '0;
            row_q    <= row_q + 4'd1;
            if (row_q == last_row) begin
              state_q <= C_DRAIN;
              count_q <= COUNT_W'(DRAIN_CYCLES - 1);
            end
          end else begin
            column_q <= column_q + 3'd1;
          end
        end
        C_DRAIN: begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= C_IDLE;
          end
        end
        default: state_q <= C_IDLE;
      endcase
    end
  end

  assign coef_dec_done       = state_q == C_DRAIN && count_q == '0;
  assign coef_matrix_rd_en   = state_q == C_MATRIX;
  assign coef_matrix_rd_bank = bank_q;
  assign coef_matrix_rd_addr = {row_q, column_q};

  // ==========================================================================
  // Operand select, one multiply a cycle
  // ==========================================================================

  logic                      matrix_valid_s1;
  logic        [        3:0] matrix_row_s1;
  logic        [        2:0] matrix_column_s1;
  logic                      matrix_last_s1;
  logic        [VALUE_W-1:0] scaled_q         [7];
  logic        [SHIFT_W-1:0] row_shift_q      [9];
  tag_t                      tag_s0;
  logic signed [VALUE_W-1:0] operand_a;
  logic signed [VALUE_W-1:0] operand_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matrix_valid_s1  <= 1'b0;
      matrix_row_s1    <= '0;
      matrix_column_s1 <= '0;
      matrix_last_s1   <= 1'b0;
    end else begin
      matrix_valid_s1 <= state_q == C_MATRIX;
      if (state_q == C_MATRIX) begin
        matrix_row_s1    <= row_q;
        matrix_column_s1 <= column_q;
        matrix_last_s1   <= column_q == order_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < 9; j++) begin
        row_shift_q[j] <= '0;
      end
    end else if (matrix_valid_s1 && matrix_column_s1 == '0) begin
      row_shift_q[matrix_row_s1] <= tables_coef_matrix[SHIFT_W-1:0];
    end
  end

  logic signed [MATRIX_W-1:0] matrix_value;

  assign matrix_value = tables_coef_matrix;

  always_comb begin
    tag_s0        = '0;
    tag_s0.op     = OP_NONE;
    tag_s0.row    = matrix_row_s1;
    tag_s0.column = count_q[2:0];
    tag_s0.last   = matrix_last_s1;
    operand_a     = dec_coef_applied[count_q[2:0]];
    operand_b     = dec_coef_scale;
    if (state_q == C_SCALE) begin
      tag_s0.op = OP_SCALE;
    end else if (matrix_valid_s1 && matrix_column_s1 != '0) begin
      tag_s0.op     = OP_MATRIX;
      tag_s0.column = matrix_column_s1 - 3'd1;
      operand_a     = scaled_q[matrix_column_s1-3'd1];
      operand_b     = VALUE_W'(matrix_value);
    end
    tag_s0.first = tag_s0.column == '0;
  end

  // ==========================================================================
  // Multiply, with the operands registered first
  // ==========================================================================

  // The operand select reaches the multiplier through a register, so the
  // select and the first partial products take a cycle each
  logic signed [  VALUE_W-1:0] operand_a_s1;
  logic signed [  VALUE_W-1:0] operand_b_s1;
  logic signed [PRODUCT_W-1:0] product_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_a_s1 <= '0;
      operand_b_s1 <= '0;
    end else begin
      operand_a_s1 <= operand_a;
      operand_b_s1 <= operand_b;
    end
  end

  hrs_est_mult_wide #(
      .SQUARE(1'b0)
  ) u_mult (
      .clk         (clk),
      .rst_n       (rst_n),
      .mult_a      (operand_a_s1),
      .mult_b      (operand_b_s1),
      .mult_product(product_s6)
  );

  // Tags, matched to the multiplier
  tag_t [PRODUCT_STAGE:1] tag_q;
  tag_t                   tag_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[PRODUCT_STAGE-1:1], tag_s0};
    end
  end

  assign tag_s6 = tag_q[PRODUCT_STAGE];

  // ==========================================================================
  // Scaled coefficients, s = sat(rnd(a * PHASE_SCALE, 16), 32)
  // ==========================================================================

  logic signed [PRODUCT_W-SCALE_FRAC:0] scaled_wide;

  assign scaled_wide = (PRODUCT_W - SCALE_FRAC + 1)'(
      (65'(product_s6) + 65'(2 ** (SCALE_FRAC - 1))) >>> SCALE_FRAC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 7; k++) begin
        scaled_q[k] <= '0;
      end
    end else if (tag_s6.op == OP_SCALE) begin
      if (scaled_wide > (PRODUCT_W - SCALE_FRAC + 1)'(VALUE_MAX)) begin
        scaled_q[tag_s6.column] <= VALUE_MAX;
      end else if (scaled_wide < -(PRODUCT_W - SCALE_FRAC + 1)'(VALUE_MAX)) begin
        scaled_q[tag_s6.column] <= -VALUE_MAX;
      end else begin
        scaled_q[tag_s6.column] <= VALUE_W'(scaled_wide);
      end
    end
  end

  // ==========================================================================
  // Row sums, then E_j = sat(rnd(t_j, SH_j), 48)
  // ==========================================================================

  // The row sum is kept in two halves. The upper half takes the lower half's
  // carry one cycle later, in the idle cycle that the shift word of the next
  // row leaves, so the sum of a row is whole one cycle after its last product.
  logic [      ROW_HALF_W-1:0] row_low_q;
  logic                        row_carry_q;
  logic [ROW_W-ROW_HALF_W-1:0] row_high_q;
  logic [      ROW_HALF_W-1:0] row_low_base;
  logic                        row_carry_base;
  logic [ROW_W-ROW_HALF_W-1:0] row_high_base;
  logic [        ROW_HALF_W:0] row_low_next;
  logic                        row_add;
  logic                        row_done_s7;
  logic [                 3:0] row_s7;
  logic                        row_done_s8;
  logic [                 3:0] row_s8;

  assign row_add        = tag_s6.op == OP_MATRIX;
  assign row_low_base   = tag_s6.first ? '0 : row_low_q;
  assign row_carry_base = tag_s6.first ? 1'b0 : row_carry_q;
  assign row_high_base  = tag_s6.first ? '0 : row_high_q;
  assign row_low_next   = {1'b0, row_low_base} + {1'b0, product_s6[ROW_HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_low_q   <= '0;
      row_carry_q <= 1'b0;
      row_high_q  <= '0;
    end else if (row_add) begin
      row_low_q <= row_low_next[ROW_HALF_W-1:0];
      row_carry_q <= row_low_next[ROW_HALF_W];
      row_high_q  <= row_high_base + product_s6[ROW_W-1:ROW_HALF_W]
                   + (ROW_W - ROW_HALF_W)'(row_carry_base);
    end else begin
      row_carry_q <= 1'b0;
      row_high_q  <= row_high_q + (ROW_W - ROW_HALF_W)'(row_carry_q);
    end
  end

  // The rounding bias 2^(SH_j - 1) is decoded with the row's last product
  // and joined to the sum in two halves, so that no stage holds both the
  // decoder and a full-width add.
  localparam int BIAS_W = 31;
  localparam int HIGH_W = ROW_W - ROW_HALF_W;

  logic signed [          SHIFT_W-1:0] shift_s6;
  logic        [           BIAS_W-1:0] bias_s6;
  logic        [           BIAS_W-1:0] bias_s7;
  logic        [         ROW_HALF_W:0] low_biased;
  logic        [       ROW_HALF_W-1:0] low_s8;
  logic                                low_carry_s8;
  logic        [           HIGH_W-1:0] high_s8;
  logic        [BIAS_W-ROW_HALF_W-1:0] bias_high_s8;

  assign shift_s6   = row_shift_q[tag_s6.row];
  assign bias_s6    = shift_s6 > 0 ? BIAS_W'(1) << (shift_s6 - SHIFT_W'(1)) : '0;
  assign low_biased = {1'b0, row_low_q} + {1'b0, bias_s7[ROW_HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_done_s7  <= 1'b0;
      row_s7       <= '0;
      bias_s7      <= '0;
      row_done_s8  <= 1'b0;
      row_s8       <= '0;
      low_s8       <= '0;
      low_carry_s8 <= 1'b0;
      high_s8      <= '0;
      bias_high_s8 <= '0;
    end else begin
      row_done_s7 <= row_add && tag_s6.last;
      row_done_s8 <= row_done_s7;
      if (row_add) begin
        row_s7  <= tag_s6.row;
        bias_s7 <= bias_s6;
      end
      if (row_done_s7) begin
        row_s8       <= row_s7;
        low_s8       <= low_biased[ROW_HALF_W-1:0];
        low_carry_s8 <= low_biased[ROW_HALF_W];
        high_s8      <= row_high_q + HIGH_W'(row_carry_q);
        bias_high_s8 <= bias_s7[BIAS_W-1:ROW_HALF_W];
      end
    end
  end

  logic signed [SHIFT_W-1:0] shift_s8;
  logic signed [    ROW_W:0] biased_s9;
  logic signed [SHIFT_W-1:0] shift_s9;
  logic                      row_done_s9;
  logic        [        3:0] row_s9;
  logic        [   HIGH_W:0] high_biased;

  assign shift_s8 = row_shift_q[row_s8];
  assign high_biased = {high_s8[HIGH_W-1], high_s8} + (HIGH_W + 1)'(low_carry_s8)
                     + (HIGH_W + 1)'(bias_high_s8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      biased_s9   <= '0;
      shift_s9    <= '0;
      row_done_s9 <= 1'b0;
      row_s9      <= '0;
    end else begin
      row_done_s9 <= row_done_s8;
      if (row_done_s8) begin
        biased_s9 <= {high_biased, low_s8};
        shift_s9  <= shift_s8;
        row_s9    <= row_s8;
      end
    end
  end

  logic signed [WIDE_W-1:0] shifted;

  always_comb begin
    if (shift_s9 >= 0) begin
      shifted = WIDE_W'(biased_s9) >>> shift_s9;
    end else begin
      shifted = WIDE_W'(biased_s9) <<< (-shift_s9);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_dec_value <= '0;
    end else if (dec_coef_start) begin
      coef_dec_value <= '0;
    end else if (row_done_s9) begin
      if (shifted > WIDE_W'(FD_MAX)) begin
        coef_dec_value[row_s9] <= FD_MAX;
      end else if (shifted < -WIDE_W'(FD_MAX)) begin
        coef_dec_value[row_s9] <= -FD_MAX;
      end else begin
        coef_dec_value[row_s9] <= W_FD'(shifted);
      end
    end
  end

endmodule

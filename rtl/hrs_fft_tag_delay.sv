// ----------------------------------------------------------------------------
// hrs_fft_tag_delay.sv : block valid, first and last delay
// ----------------------------------------------------------------------------

module hrs_fft_tag_delay #(
    parameter int DELAY = 2,
    parameter int SHIFT_MAX = 8
) (
    input  logic clk,
    input  logic rst_n,
    input  logic be_en,
    // verilator lint_off UNUSEDSIGNAL
    // The long form rebuilds valid from first and last
    input  logic tag_in_valid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic tag_in_first,
    input  logic tag_in_last,
    output logic tag_out_valid,
    output logic tag_out_first,
    output logic tag_out_last
);

  generate
    if (DELAY <= SHIFT_MAX) begin : g_shift

      // ======================================================================
      // Short delay, shift register
      // ======================================================================

      logic [DELAY-1:0] valid_q;
      logic [DELAY-1:0] first_q;
      logic [DELAY-1:0] last_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= '0;
          first_q <= '0;
          last_q  <= '0;
        end else if (be_en) begin
          valid_q <= DELAY'({valid_q, tag_in_valid});
          first_q <= DELAY'({first_q, tag_in_first});
          last_q  <= DELAY'({last_q, tag_in_last});
        end
      end

      assign tag_out_valid = valid_q[DELAY-1];
      assign tag_out_first = first_q[DELAY-1];
      assign tag_out_last  = last_q[DELAY-1];

    end else begin : g_count

      // ======================================================================
      // Long delay, one countdown per event
      // ======================================================================

      // Blocks are contiguous and starts are at least DELAY advances apart,
      // so one pending first and one pending last are enough. The valid
      // flag is rebuilt from the two delayed events.
      localparam int COUNT_W = $clog2(DELAY);

      logic               first_armed_q;
      logic               last_armed_q;
      logic [COUNT_W-1:0] first_count_q;
      logic [COUNT_W-1:0] last_count_q;
      logic               first_fire;
      logic               last_fire;

      assign first_fire = first_armed_q && first_count_q == '0;
      assign last_fire  = last_armed_q && last_count_q == '0;

      // First countdown
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          first_armed_q <= 1'b0;
          first_count_q <= '0;
        end else if (be_en) begin
          if (tag_in_first) begin
            first_armed_q <= 1'b1;
            first_count_q <= COUNT_W'(DELAY - 2);
          end else if (first_fire) begin
            first_armed_q <= 1'b0;
          end else if (first_armed_q) begin
            first_count_q <= first_count_q - COUNT_W'(1);
          end
        end
      end

      // Last countdown
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_armed_q <= 1'b0;
          last_count_q <= '0;
        end else if (be_en) begin
          if (tag_in_last) begin
            last_armed_q <= 1'b1;
            last_count_q <= COUNT_W'(DELAY - 2);
          end else if (last_fire) begin
            last_armed_q <= 1'b0;
          end else if (last_armed_q) begin
            last_count_q <= last_count_q - COUNT_W'(1);
          end
        end
      end

      // Output flags
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_out_valid <= 1'b0;
          tag_out_first <= 1'b0;
          tag_out_last  <= 1'b0;
        end else if (be_en) begin
          tag_out_valid <= first_fire | (tag_out_valid & ~tag_out_last);
          tag_out_first <= first_fire;
          tag_out_last  <= last_fire;
        end
      end

    end
  endgenerate

endmodule

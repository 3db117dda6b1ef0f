// ----------------------------------------------------------------------------
// hrs_axis_bfm.sv : receive stream driver from a case file
// ----------------------------------------------------------------------------

module hrs_axis_bfm
  import hrs_pkg::*;
  import hrs_tb_pkg::*;
#(
    parameter int STREAM = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  int                     cycle,
    output logic                   tvalid,
    input  logic                   tready,
    output logic [AXIS_DATA_W-1:0] tdata,
    output logic                   tlast,
    output logic                   done,
    output int unsigned            input_wait,
    output int unsigned            beats_sent
);

  string                   name;
  int                      beat_cycle [$];
  logic                    beat_last  [$];
  logic [AXIS_DATA_W-1:0]  beat_data  [$];
  int                      next_beat;
  int                      slip;
  int unsigned             beats_lost;
  logic                    valid_q;

  // ==========================================================================
  // Beat list
  // ==========================================================================

  initial begin
    int                     fd;
    int                     line_number;
    int                     cycle_value;
    int                     last_value;
    string                  line;
    string                  file;
    logic [AXIS_DATA_W-1:0] data_value;

    name       = $sformatf("stream %0d", STREAM);
    file       = $sformatf("stream%0d.txt", STREAM);
    next_beat  = 0;
    slip       = 0;
    beats_lost = 0;
    input_wait = 0;
    beats_sent = 0;
    fd         = open_case_file(file, 1'b0, name);
    line_number = 0;
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        if ($sscanf(line, "%d %h %h", cycle_value, last_value, data_value) != 3) begin
          tb_error(name, $sformatf("%s line %0d cannot be parsed: %s", file, line_number,
                                   trim(line)));
          continue;
        end
        if (cycle_value < 0 ||
            (beat_cycle.size() > 0 && cycle_value <= beat_cycle[beat_cycle.size()-1])) begin
          tb_error(name, $sformatf("%s line %0d: cycle %0d is not after the beat before",
                                   file, line_number, cycle_value));
          continue;
        end
        beat_cycle.push_back(cycle_value);
        beat_last.push_back(last_value[0]);
        beat_data.push_back(data_value);
      end
      $fclose(fd);
    end
    tb_note(name, $sformatf("%0d beats", beat_cycle.size()));
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  // Every beat goes out at its own cycle plus the stall cycles seen so far.
  // A held beat is simply due again in the next cycle.
  always @(posedge clk) begin
    if (valid_q) begin
      if (!rst_n) begin
        beats_lost++;
        tb_note(name, $sformatf("beat %0d abandoned by reset at cycle %0d", next_beat, cycle));
        next_beat++;
      end else if (tready) begin
        beats_sent++;
        next_beat++;
      end else begin
        input_wait++;
        slip++;
      end
    end

    while (next_beat < beat_cycle.size() && beat_cycle[next_beat] + slip <= cycle) begin
      beats_lost++;
      tb_note(name, $sformatf("beat %0d due at cycle %0d fell in a reset", next_beat,
                              beat_cycle[next_beat] + slip));
      next_beat++;
    end

    if (next_beat < beat_cycle.size() && beat_cycle[next_beat] + slip == cycle + 1) begin
      valid_q <= 1'b1;
      tdata   <= beat_data[next_beat];
      tlast   <= beat_last[next_beat];
    end else begin
      valid_q <= 1'b0;
      tdata   <= '0;
      tlast   <= 1'b0;
    end
  end

  initial begin
    valid_q = 1'b0;
    tdata   = '0;
    tlast   = 1'b0;
  end

  // Silent in reset, whatever the schedule says
  assign tvalid = valid_q & rst_n;
  assign done   = (next_beat >= beat_cycle.size()) && !valid_q;

endmodule

// ----------------------------------------------------------------------------
// hrs_seq_bfm.sv : sequencer pulse driver from a case file
// ----------------------------------------------------------------------------

module hrs_seq_bfm
  import hrs_pkg::*;
  import hrs_tb_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  int                   cycle,
    output logic                 seq_frame_pulse,
    output logic                 seq_chirp_pulse,
    output logic [PROFILE_W-1:0] seq_profile,
    output logic                 done
);

  localparam string NAME = "sequencer";

  int                   pulse_cycle   [$];
  logic                 pulse_frame   [$];
  logic                 pulse_chirp   [$];
  logic [PROFILE_W-1:0] pulse_profile [$];
  int                   next_pulse;
  logic                 frame_q;
  logic                 chirp_q;
  logic [31:0]          random_state;

  // ==========================================================================
  // Pulse list
  // ==========================================================================

  initial begin
    int    fd;
    int    line_number;
    int    cycle_value;
    int    frame_value;
    int    chirp_value;
    int    profile_value;
    string line;

    next_pulse   = 0;
    frame_q      = 1'b0;
    chirp_q      = 1'b0;
    seq_profile  = '0;
    random_state = seed_state(param_value("seed", 1, 1'b1, NAME), 17);
    fd           = open_case_file("pulses.txt", 1'b0, NAME);
    line_number  = 0;
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        line_number++;
        if (skip_line(line)) continue;
        if ($sscanf(line, "%d %h %h %h", cycle_value, frame_value, chirp_value,
                    profile_value) != 4 || frame_value > 1 || chirp_value > 1 ||
            profile_value >= N_PROFILES) begin
          tb_error(NAME, $sformatf("pulses.txt line %0d cannot be parsed: %s", line_number,
                                   trim(line)));
          continue;
        end
        if (cycle_value < 0 ||
            (pulse_cycle.size() > 0 && cycle_value <= pulse_cycle[pulse_cycle.size()-1])) begin
          tb_error(NAME, $sformatf("pulses.txt line %0d: cycle %0d is not after the line before",
                                   line_number, cycle_value));
          continue;
        end
        pulse_cycle.push_back(cycle_value);
        pulse_frame.push_back(frame_value[0]);
        pulse_chirp.push_back(chirp_value[0]);
        pulse_profile.push_back(profile_value[PROFILE_W-1:0]);
      end
      $fclose(fd);
    end
    tb_note(NAME, $sformatf("%0d pulse cycles", pulse_cycle.size()));
  end

  // ==========================================================================
  // Driver
  // ==========================================================================

  // seq_profile carries a random value outside chirp pulses, because the
  // block must sample it only with the pulse.
  always @(posedge clk) begin
    if ((frame_q || chirp_q) && !rst_n)
      tb_note(NAME, $sformatf("pulse of cycle %0d fell in a reset", cycle));

    while (next_pulse < pulse_cycle.size() && pulse_cycle[next_pulse] <= cycle) begin
      tb_error(NAME, $sformatf("pulse of cycle %0d was never driven", pulse_cycle[next_pulse]));
      next_pulse++;
    end

    if (next_pulse < pulse_cycle.size() && pulse_cycle[next_pulse] == cycle + 1) begin
      frame_q     <= pulse_frame[next_pulse];
      chirp_q     <= pulse_chirp[next_pulse];
      seq_profile <= pulse_chirp[next_pulse] ? pulse_profile[next_pulse]
                                             : PROFILE_W'(next_random(random_state));
      next_pulse++;
    end else begin
      frame_q     <= 1'b0;
      chirp_q     <= 1'b0;
      seq_profile <= PROFILE_W'(next_random(random_state));
    end
  end

  assign seq_frame_pulse = frame_q & rst_n;
  assign seq_chirp_pulse = chirp_q & rst_n;
  assign done            = (next_pulse >= pulse_cycle.size()) && !frame_q && !chirp_q;

endmodule

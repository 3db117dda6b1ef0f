// ----------------------------------------------------------------------------
// hrs_frame_tb_pkg.sv : frame testbench types and word parsing
// ----------------------------------------------------------------------------

package hrs_frame_tb_pkg;

  import hrs_tb_pkg::*;

  // ==========================================================================
  // Memory model settings
  // ==========================================================================

  localparam int MEM_CHANNELS = 5;
  localparam int MEM_RANGES = 16;
  localparam int MEM_PERCENT_W = 7;
  localparam int MEM_LATENCY_W = 16;
  localparam int MEM_RANGE_COUNT_W = 5;

  typedef enum int {
    MEM_AR = 0,
    MEM_R  = 1,
    MEM_AW = 2,
    MEM_W  = 3,
    MEM_B  = 4
  } mem_channel_e;

  // Error ranges are [low, high) on the burst address
  typedef struct packed {
    logic [MEM_CHANNELS-1:0][MEM_PERCENT_W-1:0] stall_percent;
    logic [MEM_LATENCY_W-1:0]                   latency_min;
    logic [MEM_LATENCY_W-1:0]                   latency_max;
    logic [MEM_RANGE_COUNT_W-1:0]               read_error_count;
    logic [MEM_RANGES-1:0][31:0]                read_error_low;
    logic [MEM_RANGES-1:0][31:0]                read_error_high;
    logic [MEM_RANGE_COUNT_W-1:0]               write_error_count;
    logic [MEM_RANGES-1:0][31:0]                write_error_low;
    logic [MEM_RANGES-1:0][31:0]                write_error_high;
  } mem_config_t;

  localparam mem_config_t MEM_CONFIG_DEFAULT = '{
      latency_min: 16'd2,
      latency_max: 16'd2,
      default: '0
  };

  function automatic bit in_ranges(logic [31:0] address, logic [MEM_RANGE_COUNT_W-1:0] count,
                                   logic [MEM_RANGES-1:0][31:0] low,
                                   logic [MEM_RANGES-1:0][31:0] high);
    for (int i = 0; i < MEM_RANGES; i++)
    if (i < int'(count) && address >= low[i] && address < high[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int channel_index(string name);
    case (name)
      "ar": return MEM_AR;
      "r": return MEM_R;
      "aw": return MEM_AW;
      "w": return MEM_W;
      "b": return MEM_B;
      default: return -1;
    endcase
  endfunction

  // Quiet cycles on every AXI channel after the program ends. A Doppler row
  // of 512 points over 16 channels takes 4,096 cycles with no memory access.
  localparam int DEFAULT_DRAIN = 5000;

  function automatic longint seed_plusarg();
    longint seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // The frame processor's case folder. A system case keeps it apart from the
  // range processor's case, which +case names.
  function automatic string frame_case_dir();
    string dir;
    if (!$value$plusargs("frame_case=%s", dir)) dir = case_dir();
    return dir;
  endfunction

  // ==========================================================================
  // Words and numbers
  // ==========================================================================

  // Words of a line up to a comment
  function automatic void split_words(string line, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == 8'd35 || is_space(line[i])) begin
        if (start >= 0) words.push_back(line.substr(start, i - 1));
        start = -1;
        if (i < line.len() && line[i] == 8'd35) break;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit is_digit(byte character);
    return character >= 8'd48 && character <= 8'd57;
  endfunction

  function automatic bit is_hex_digit(byte character);
    return is_digit(character) || (character >= 8'd65 && character <= 8'd70) ||
        (character >= 8'd97 && character <= 8'd102);
  endfunction

  // Hex with 0x or decimal. Returns 0 for any other word.
  function automatic bit parse_number(string word, output longint unsigned value);
    string digits;
    value = 0;
    if (word.len() > 2 && word[0] == 8'd48 && (word[1] == 8'd120 || word[1] == 8'd88)) begin
      digits = word.substr(2, word.len() - 1);
      if (digits.len() > 16) return 1'b0;
      foreach (digits[i]) if (!is_hex_digit(digits[i])) return 1'b0;
      void'($sscanf(digits, "%h", value));
      return 1'b1;
    end
    if (word.len() == 0 || word.len() > 19) return 1'b0;
    foreach (word[i]) if (!is_digit(word[i])) return 1'b0;
    void'($sscanf(word, "%d", value));
    return 1'b1;
  endfunction

  // Bare hex of a fixed number of digits, as in the memory images
  function automatic bit parse_hex_word(string word, int digits);
    if (word.len() != digits) return 1'b0;
    foreach (word[i]) if (!is_hex_digit(word[i])) return 1'b0;
    return 1'b1;
  endfunction

endpackage

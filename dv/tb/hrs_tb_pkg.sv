// ----------------------------------------------------------------------------
// hrs_tb_pkg.sv : case files, errors and random draws
// ----------------------------------------------------------------------------

package hrs_tb_pkg;

  // ==========================================================================
  // Error record
  // ==========================================================================

  int unsigned error_count = 0;
  string       first_error = "";

  function automatic void tb_error(string source, string message);
    string text;
    text = $sformatf("%s: %s", source, message);
    $display("ERROR: %s", text);
    if (error_count == 0) first_error = text;
    error_count++;
  endfunction

  function automatic void tb_note(string source, string message);
    $display("NOTE: %s: %s", source, message);
  endfunction

  // ==========================================================================
  // Case and run folders
  // ==========================================================================

  function automatic string case_dir();
    string dir;
    if (!$value$plusargs("case=%s", dir)) dir = ".";
    return dir;
  endfunction

  function automatic string run_dir();
    string dir;
    if (!$value$plusargs("run=%s", dir)) dir = ".";
    return dir;
  endfunction

  // Opens a case file for reading, 0 when it is missing
  function automatic int open_case_file(string name, bit optional, string source);
    int fd;
    fd = $fopen({case_dir(), "/", name}, "r");
    if (fd == 0 && !optional) tb_error(source, {"cannot open ", case_dir(), "/", name});
    return fd;
  endfunction

  function automatic int open_run_file(string name, string source);
    int fd;
    fd = $fopen({run_dir(), "/", name}, "w");
    if (fd == 0) tb_error(source, {"cannot write ", run_dir(), "/", name});
    return fd;
  endfunction

  // ==========================================================================
  // Line helpers
  // ==========================================================================

  function automatic bit is_space(byte character);
    // Codes, not string literals, because the simulators differ on "\n"
    return character == 8'd32 || character == 8'd9 || character == 8'd10 || character == 8'd13;
  endfunction

  // Blank lines and comment lines carry nothing
  function automatic bit skip_line(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == 8'd35) return 1'b1;
      if (!is_space(line[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string trim(string line);
    int first;
    int last;
    first = 0;
    last  = line.len() - 1;
    while (first <= last && is_space(line[first])) first++;
    while (last >= first && is_space(line[last])) last--;
    if (first > last) return "";
    return line.substr(first, last);
  endfunction

  // Words on a line, up to a comment
  function automatic int count_words(string line);
    int  count;
    bit  in_word;
    count  = 0;
    in_word = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == 8'd35) break;
      if (is_space(line[i])) in_word = 1'b0;
      else if (!in_word) begin
        in_word = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  // Value of one decimal key of params.txt, or the default when absent
  function automatic longint param_value(string key, longint default_value, bit required,
                                         string source);
    int     fd;
    string  line;
    string  name;
    longint value;
    longint result;
    bit     found;
    found  = 1'b0;
    result = default_value;
    fd     = open_case_file("params.txt", 1'b0, source);
    if (fd == 0) return default_value;
    while ($fgets(line, fd) > 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%s %d", name, value) == 2 && name == key) begin
        result = value;
        found  = 1'b1;
      end
    end
    $fclose(fd);
    if (!found && required) tb_error(source, {"params.txt has no ", key});
    return result;
  endfunction

  function automatic string param_word(string key, string source);
    int    fd;
    string line;
    string name;
    string value;
    string result;
    result = "";
    fd     = open_case_file("params.txt", 1'b0, source);
    if (fd == 0) return result;
    while ($fgets(line, fd) > 0) begin
      if (skip_line(line)) continue;
      if ($sscanf(line, "%s %s", name, value) == 2 && name == key) result = value;
    end
    $fclose(fd);
    if (result == "") tb_error(source, {"params.txt has no ", key});
    return result;
  endfunction

  // ==========================================================================
  // Random draws
  // ==========================================================================

  // A xorshift generator gives both simulators the same sequence for a seed,
  // so a failing seed reproduces in either one.
  function automatic logic [31:0] next_random(ref logic [31:0] state);
    logic [31:0] x;
    x = (state == 32'd0) ? 32'h9E37_79B9 : state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    state = x;
    return x;
  endfunction

  function automatic logic [31:0] seed_state(longint seed, int stream);
    logic [31:0] state;
    state = 32'(seed) ^ (32'h85EB_CA6B * 32'(stream + 1));
    if (state == 32'd0) state = 32'h1234_5678;
    return state;
  endfunction

endpackage

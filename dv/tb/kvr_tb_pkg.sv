// -----------------------------------------------------------------------------
// kvr_tb_pkg.sv : testbench checks, script parsing and shared state
// -----------------------------------------------------------------------------

package kvr_tb_pkg;

  // ===========================================================================
  // Check tally
  // ===========================================================================

  localparam int unsigned MaxReported = 20;

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  longint unsigned cycle = 0;
  string case_name = "";

  function automatic void check_pass();
    checks_passed++;
  endfunction

  function automatic void check_fail(string message);
    checks_failed++;
    if (checks_failed <= MaxReported) begin
      $display("FAIL case %s cycle %0d: %s", case_name, cycle, message);
    end else if (checks_failed == MaxReported + 1) begin
      $display("FAIL case %s: further failures not printed", case_name);
    end
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) check_pass();
    else check_fail(message);
  endfunction

  // ===========================================================================
  // Background state read by the watchdog and the interpreter
  // ===========================================================================

  int unsigned jobs_outstanding;
  bit progress;

  // ===========================================================================
  // Script parsing
  // ===========================================================================

  typedef string tokens_t[$];
  typedef logic [63:0] values_t[$];

  function automatic tokens_t split_line(string line);
    tokens_t tokens;
    string   word = "";
    for (int i = 0; i < line.len(); i++) begin
      byte character = line[i];
      if (character == "#") break;
      // Tab, line feed, carriage return or space
      if (character inside {8'd9, 8'd10, 8'd13, 8'd32}) begin
        if (word.len() != 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word.len() != 0) tokens.push_back(word);
    return tokens;
  endfunction

  function automatic bit parse_hex(string text, output logic [63:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > 16) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte character = text[i];
      logic [3:0] digit;
      if (character >= "0" && character <= "9") digit = 4'(int'(character) - "0");
      else if (character >= "a" && character <= "f") digit = 4'(int'(character) - "a" + 10);
      else if (character >= "A" && character <= "F") digit = 4'(int'(character) - "A" + 10);
      else return 1'b0;
      value = {value[59:0], digit};
    end
    return 1'b1;
  endfunction

  function automatic bit parse_decimal(string text, output longint unsigned value);
    value = 0;
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte character = text[i];
      if (character < "0" || character > "9") return 1'b0;
      value = value * 10 + longint'(character) - longint'("0");
    end
    return 1'b1;
  endfunction

  // One hex value or several joined by | (any) or / (tied)
  function automatic bit parse_choices(string text, output values_t values, output bit tied);
    int start = 0;
    values = {};
    tied   = 1'b0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] == "/") tied = 1'b1;
      if (i == text.len() || text[i] == "|" || text[i] == "/") begin
        logic [63:0] value;
        if (!parse_hex(text.substr(start, i - 1), value)) return 1'b0;
        values.push_back(value);
        start = i + 1;
      end
    end
    return 1'b1;
  endfunction

  function automatic string show(values_t choices, int digits);
    string text = "";
    foreach (choices[i]) begin
      text = {
        text,
        (i == 0) ? "" : "|",
        (digits == 1) ? $sformatf("%0h", choices[i][3:0]) : $sformatf("%08h", choices[i][31:0])
      };
    end
    return text;
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // Every model keeps its own xorshift state, so a change of traffic in one
  // model leaves the random sequence of the others unchanged.
  function automatic int unsigned xorshift(int unsigned state);
    int unsigned value = state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  function automatic int unsigned seed_state(int unsigned seed, int unsigned stream);
    int unsigned value = seed * 32'h9E37_79B9 + stream * 32'h85EB_CA6B + 32'h2545_F491;
    if (value == 0) value = 32'h1234_5678;
    repeat (4) value = xorshift(value);
    return value;
  endfunction

endpackage

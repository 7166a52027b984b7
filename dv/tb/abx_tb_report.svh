// Test result bookkeeping

class abx_tb_report;
  static int unsigned errors;
  static string first_error = "";
  static bit quiet;

  // Errors a checker self test provokes on purpose, by message fragment
  static string expected[$];
  static int unsigned expected_hits[string];

  static function bit contains(string text, string fragment);
    if (fragment.len() == 0) return 1;
    for (int i = 0; i + fragment.len() <= text.len(); i++) begin
      if (text.substr(i, i + fragment.len() - 1) == fragment) return 1;
    end
    return 0;
  endfunction

  static function void expect_error(string fragment);
    expected.push_back(fragment);
    expected_hits[fragment] = 0;
  endfunction

  static function void error(string message);
    foreach (expected[i]) begin
      if (contains(message, expected[i])) begin
        expected_hits[expected[i]]++;
        $display("[%0t] provoked: %s", $time, message);
        return;
      end
    end
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 50) $display("[%0t] ERROR: %s", $time, message);
  endfunction

  static function void info(string message);
    if (!quiet) $display("[%0t] %s", $time, message);
  endfunction

  static function void check(bit condition, string message);
    if (!condition) error(message);
  endfunction

  static function void clear();
    errors = 0;
    first_error = "";
  endfunction
endclass

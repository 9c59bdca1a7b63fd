// Error counting shared by every checker

class ous_det_report;
  static int errors = 0;
  static longint cycle = 0;
  static int print_limit = 40;
  static string first_error = "";

  static function void error(string source, string message);
    string line;
    line = $sformatf("[%s] cycle %0d: %s", source, cycle, message);
    if (errors == 0) first_error = line;
    errors++;
    if (errors <= print_limit) $display("ERROR %s", line);
    else if (errors == print_limit + 1) $display("ERROR further errors not printed");
  endfunction

  static function void note(string source, string message);
    $display("NOTE  [%s] cycle %0d: %s", source, cycle, message);
  endfunction
endclass

module nhn_sf_budget_tb;
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;

  localparam int unsigned MacroDepth = 2048;
  localparam real LimitBits = 40.0;

  initial begin
    string test_name;
    longint unsigned macros;
    longint unsigned storage_bits;
    longint unsigned tracked_lines;
    real bits_per_line;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "sf_budget/storage";
    end

    // every way of every bank is a column of macro words
    if (SfUseMacro) begin
      macros = longint'(SfWays) * SfBanks * ((SfRows + MacroDepth - 1) / MacroDepth);
      storage_bits = macros * MacroDepth * MacroWordW;
    end else begin
      macros = 0;
      storage_bits = longint'(SfWays) * SfSets * SfWordW;
    end
    tracked_lines = longint'(SfWays) * SfSets;
    bits_per_line = real'(storage_bits) / real'(tracked_lines);

    $display("build %s: %0d sets x %0d ways, entry %0d bits, word %0d bits, %0d macros", BuildName,
             SfSets, SfWays, EntryW, SfWordW, macros);
    $display("TARGET sf_bits_per_line %0.2f %0.0f", bits_per_line, LimitBits);
    if (EntryW + 1 > MacroWordW) begin
      $display("ERROR: entry and replacement bit need %0d bits, macro word has %0d", EntryW + 1,
               MacroWordW);
      $fatal(1, "TEST %s FAILED", test_name);
    end else if (bits_per_line > LimitBits) begin
      $display("ERROR: %0.2f bits per tracked line exceeds %0.0f", bits_per_line, LimitBits);
      $fatal(1, "TEST %s FAILED", test_name);
    end else begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end
  end

endmodule

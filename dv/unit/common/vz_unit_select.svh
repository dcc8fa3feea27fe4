// =============================================================================
// vz_unit_select.svh : named test selection of unit testbenches
// =============================================================================

// Included in the testbench module after its check counters. The count of
// failed checks is read from `failed`, or from the variable that the bench
// names in VZ_SELECT_FAILED before the include.

`ifndef VZ_SELECT_FAILED
`define VZ_SELECT_FAILED failed
`endif

// =============================================================================
// Selection state
// =============================================================================

string       select_name;
bit          select_read    = 1'b0;
bit          select_found   = 1'b0;
bit          test_open      = 1'b0;
string       test_current;
int unsigned test_fail_base;
bit          test_listed       [string];

// =============================================================================
// Test boundaries
// =============================================================================

// closing line of the running test, with failures outside the counter
function automatic void close_test(input int unsigned extra);
  int unsigned failures;
  if (!test_open) return;
  test_open = 1'b0;
  failures  = `VZ_SELECT_FAILED - test_fail_base + extra;
  if (failures == 0) begin
    $display("test %s: passed", test_current);
  end else begin
    $display("test %s: failed (%0d checks)", test_current, failures);
  end
endfunction

// One call per test in the sequence. It closes the previous test and opens
// this one when +test names it, or when no +test is given.
function automatic bit selected(input string name);
  if (!select_read) begin
    select_read = 1'b1;
    if (!$value$plusargs("test=%s", select_name)) select_name = "";
  end
  close_test(0);

  if (test_listed.exists(name)) begin
    $fatal(1, "test %s is listed twice", name);
  end
  test_listed[name] = 1'b1;

  if ((select_name != "") && (select_name != name)) return 1'b0;
  select_found   = 1'b1;
  test_open      = 1'b1;
  test_current   = name;
  test_fail_base = `VZ_SELECT_FAILED;
  return 1'b1;
endfunction

// true when no +test is given and every test runs
function automatic bit whole_suite();
  string name;
  return !$value$plusargs("test=%s", name);
endfunction

// after the last test, before the checks of the whole run
function automatic void end_tests();
  close_test(0);
  if ((select_name != "") && !select_found) begin
    $fatal(1, "unknown test %s", select_name);
  end
endfunction

// =============================================================================
// vz_integrity_rr.sv : round-robin pick over a request vector
// =============================================================================

module vz_integrity_rr #(
  parameter int unsigned Width = 32,

  localparam int unsigned IdxW = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [Width-1:0] req_i,
  input  logic             take_i,
  output logic             valid_o,
  output logic [ IdxW-1:0] idx_o
);

  logic [ IdxW-1:0] ptr_q;
  logic [Width-1:0] below;
  logic [Width-1:0] upper;
  logic [Width-1:0] upper_first;
  logic [Width-1:0] low_first;
  logic [Width-1:0] grant;

  // lowest set bit, each bit against an OR of the bits below it
  function automatic logic [Width-1:0] first_set(input logic [Width-1:0] vec);
    logic [Width-1:0] first;
    for (int i = 0; i < Width; i++) begin
      first[i] = vec[i] && !(|(vec & ((Width'(1) << i) - Width'(1))));
    end
    return first;
  endfunction

  // requests at or above the pointer first, then from the bottom
  assign below       = (Width'(1) << ptr_q) - Width'(1);
  assign upper       = req_i & ~below;

  assign upper_first = first_set(upper);
  assign low_first   = first_set(req_i);
  assign grant       = (|upper) ? upper_first : low_first;

  always_comb begin
    idx_o = '0;
    for (int i = 0; i < Width; i++) begin
      idx_o = idx_o | (grant[i] ? IdxW'(i) : '0);
    end
  end

  assign valid_o = |req_i;

  // the search starts after the last request taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (take_i && valid_o) begin
      ptr_q <= (32'(idx_o) == Width - 1) ? '0 : idx_o + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_pick_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> req_i[idx_o]);

  a_grant_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(grant) && (valid_o == (grant != '0)));

  a_ptr_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(ptr_q) < Width);

  a_take_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({req_i, take_i}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule

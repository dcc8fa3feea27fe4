// =============================================================================
// vz_fifo.sv : flop-based FIFO with registered output
// =============================================================================

module vz_fifo #(
  parameter int unsigned Depth       = 4,
  parameter type         data_t      = logic [31:0],
  parameter bit          FallThrough = 1'b0,

  localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              flush_i,

  // input side
  input  logic              in_valid_i,
  output logic              in_ready_o,
  input  data_t             in_data_i,

  // output side
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output data_t             out_data_o,

  output logic [CountW-1:0] count_o
);

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  data_t             mem [Depth];
  logic [PtrW-1:0]   wr_ptr_q;
  logic [PtrW-1:0]   rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic              ready_q;
  logic              push;
  logic              pop;

  // ready is a flop so that it stays low while in reset
  assign in_ready_o  = ready_q;
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem[rd_ptr_q];
  assign count_o     = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // ===========================================================================
  // Pointers and count
  // ===========================================================================

  always_comb begin
    count_next = count_q;
    if (flush_i) begin
      count_next = '0;
    end else if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // a flush also drops the push of the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      ready_q  <= 1'b0;
    end else begin
      count_q <= count_next;
      ready_q <= (count_next != FullCount);
      if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      mem[wr_ptr_q] <= in_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  if (Depth < 1) begin : gen_depth_check
    $error("vz_fifo: Depth must be at least 1");
  end

  if (FallThrough) begin : gen_fall_through_check
    $error("vz_fifo: FallThrough is not supported");
  end

  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({in_valid_i, out_ready_i, flush_i}));

  // always true when Depth + 1 is a power of two
  /* verilator lint_off CMPCONST */
  a_count_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= FullCount);
  /* verilator lint_on CMPCONST */

  a_full_blocks: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == FullCount) |-> !in_ready_o);

  a_ready_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o |-> (count_q != FullCount));

  a_out_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o));

  a_ptr_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(wr_ptr_q) < Depth && 32'(rd_ptr_q) < Depth);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule

// =============================================================================
// vz_csum_reduce.sv : pipelined Barrett reduction of a checksum sum
// =============================================================================

module vz_csum_reduce
  import vz_pkg::*;
#(
  parameter int unsigned SumW = 64,
  parameter int unsigned TagW = 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [TagW-1:0]  in_tag_i,
  input  logic [SumW-1:0]  in_sum_i,
  input  logic [WordW-1:0] in_q_i,
  input  logic [WordW:0]   in_mu_i,
  input  logic [5:0]       in_k_i,

  output logic             out_valid_o,
  output logic [TagW-1:0]  out_tag_o,
  output logic [WordW-1:0] out_r_o
);

  // The sum is folded in 16-bit digits from the top, r = (r * 2^16 + d) mod q.
  // With r < q < 2^k each step reduces a value below 2^(k+16) <= 2^(2k-1),
  // inside the range of one Barrett step with mu = floor(2^(2k) / q), so q
  // must exceed 2^16. The first step takes the top two digits. A token runs
  // the six-stage step once per step, and new sums enter in the slots that
  // no token recirculates into.
  // verilog_format: off
  localparam int unsigned DigitW = 16;
  localparam int unsigned Steps  = (SumW - DigitW) / DigitW;
  localparam int unsigned PassW  = (Steps > 1) ? $clog2(Steps) : 1;
  localparam int unsigned VW     = WordW + DigitW;
  localparam int unsigned RestW  = SumW - WordW;
  localparam int unsigned MuW    = WordW + 1;
  localparam int unsigned KW     = 6;
  localparam int unsigned AW     = DigitW + 1;
  localparam int unsigned MuLoW  = 17;
  localparam int unsigned BW     = AW + MuW;
  localparam int unsigned TW     = AW + 1;
  localparam int unsigned TqW    = TW + DigitW;
  localparam int unsigned R1W    = WordW + 3;
  // verilog_format: on

  if ((SumW % DigitW != 0) || (SumW < WordW + 2 * DigitW)) begin : gen_width_check
    $error("vz_csum_reduce: SumW must be a multiple of 16 and at least 64");
  end

  typedef struct packed {
    logic             valid;
    logic [TagW-1:0]  tag;
    logic [PassW-1:0] pass;
    logic [RestW-1:0] rest;
    logic [WordW-1:0] q;
    logic [MuW-1:0]   mu;
    logic [KW-1:0]    k;
    logic [VW-1:0]    v;
  } token_t;

  token_t               t1_q;
  token_t               t2_q;
  token_t               t3_q;
  token_t               t4_q;
  token_t               t5_q;
  // the last stage no longer needs the value it reduced
  /* verilator lint_off UNUSEDSIGNAL */
  token_t               t6_q;
  /* verilator lint_on UNUSEDSIGNAL */
  token_t               entry;
  logic                 recirc;
  logic [AW-1:0]        a_q;
  logic [MuLoW+AW-1:0]  mul_lo_q;
  logic [BW-MuLoW-1:0]  mul_hi_q;
  logic [TW-1:0]        quot_q;
  logic [TqW-1:0]       tq_lo_q;
  logic [TqW-1:0]       tq_hi_q;
  logic [R1W-1:0]       r1_q;
  logic [WordW-1:0]     r_q;

  // ===========================================================================
  // Entry
  // ===========================================================================

  // the input is registered first to keep the caller's selection off the shifter
  logic             buf_valid_q;
  logic [TagW-1:0]  buf_tag_q;
  logic [SumW-1:0]  buf_sum_q;
  logic [WordW-1:0] buf_q_q;
  logic [MuW-1:0]   buf_mu_q;
  logic [KW-1:0]    buf_k_q;
  logic             accept;

  assign recirc     = t6_q.valid && (t6_q.pass != PassW'(Steps - 1));
  assign in_ready_o = !buf_valid_q;
  assign accept     = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= 1'b0;
    end else if (accept) begin
      buf_valid_q <= 1'b1;
    end else if (!recirc) begin
      buf_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      buf_tag_q <= in_tag_i;
      buf_sum_q <= in_sum_i;
      buf_q_q   <= in_q_i;
      buf_mu_q  <= in_mu_i;
      buf_k_q   <= in_k_i;
    end
  end

  always_comb begin
    entry = '0;
    if (recirc) begin
      entry.valid = 1'b1;
      entry.tag   = t6_q.tag;
      entry.pass  = t6_q.pass + 1'b1;
      entry.rest  = t6_q.rest << DigitW;
      entry.q     = t6_q.q;
      entry.mu    = t6_q.mu;
      entry.k     = t6_q.k;
      entry.v     = {r_q, t6_q.rest[RestW-1-:DigitW]};
    end else begin
      entry.valid = buf_valid_q;
      entry.tag   = buf_tag_q;
      entry.pass  = '0;
      entry.rest  = buf_sum_q[RestW-1:0];
      entry.q     = buf_q_q;
      entry.mu    = buf_mu_q;
      entry.k     = buf_k_q;
      entry.v     = {WordW'(buf_sum_q[SumW-1-:DigitW]), buf_sum_q[SumW-DigitW-1-:DigitW]};
    end
  end

  // ===========================================================================
  // Barrett step
  // ===========================================================================

  logic [BW-1:0]  b;
  logic [R1W-1:0] tq;
  logic [R1W:0]   minus_q;
  logic [R1W:0]   minus_2q;

  assign b        = (BW'(mul_hi_q) << MuLoW) + BW'(mul_lo_q);
  assign tq       = R1W'((TqW + DigitW)'(tq_hi_q) << DigitW) + R1W'(tq_lo_q);
  assign minus_q  = {1'b0, r1_q} - (R1W + 1)'(t5_q.q);
  assign minus_2q = {1'b0, r1_q} - ((R1W + 1)'(t5_q.q) << 1);

  always_ff @(posedge clk_i) begin
    a_q      <= AW'(entry.v >> (entry.k - 1'b1));
    mul_lo_q <= (MuLoW + AW)'(a_q) * (MuLoW + AW)'(t1_q.mu[MuLoW-1:0]);
    mul_hi_q <= (BW - MuLoW)'(a_q) * (BW - MuLoW)'(t1_q.mu[MuW-1:MuLoW]);
    quot_q   <= TW'(b >> (t2_q.k + 1'b1));
    tq_lo_q  <= TqW'(quot_q) * TqW'(t3_q.q[DigitW-1:0]);
    tq_hi_q  <= TqW'(quot_q) * TqW'(t3_q.q[WordW-1:DigitW]);
    r1_q     <= R1W'(t4_q.v) - tq;
    if (!minus_q[R1W]) begin
      r_q <= minus_2q[R1W] ? WordW'(minus_q) : WordW'(minus_2q);
    end else begin
      r_q <= WordW'(r1_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_q <= '0;
      t2_q <= '0;
      t3_q <= '0;
      t4_q <= '0;
      t5_q <= '0;
      t6_q <= '0;
    end else begin
      t1_q <= entry;
      t2_q <= t1_q;
      t3_q <= t2_q;
      t4_q <= t3_q;
      t5_q <= t4_q;
      t6_q <= t5_q;
    end
  end

  assign out_valid_o = t6_q.valid && (t6_q.pass == PassW'(Steps - 1));
  assign out_tag_o   = t6_q.tag;
  assign out_r_o     = r_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_in_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(in_valid_i));

  a_modulus: assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> in_q_i[0] && (in_q_i > 32'h0001_0000) && (in_k_i > 6'd16) && (in_k_i <= 6'd32));

  a_buffer_drains: assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_valid_q && !recirc |=> !buf_valid_q);

  a_barrett_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    t5_q.valid |-> r1_q < 3 * R1W'(t5_q.q));

  a_result_reduced: assert property (@(posedge clk_i) disable iff (!rst_ni)
    t6_q.valid |-> r_q < t6_q.q);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule

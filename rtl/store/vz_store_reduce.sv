// =============================================================================
// vz_store_reduce.sv : 64-bit checksum reduced modulo q by Barrett
// =============================================================================

module vz_store_reduce
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,

  input  logic             start_i,
  input  logic [CsumW-1:0] sum_i,
  input  logic [WordW-1:0] q_i,
  input  logic [WordW:0]   mu_i,
  input  logic [5:0]       k_i,
  output logic             busy_o,

  output logic             done_o,
  output logic [WordW-1:0] r_o
);

  // Horner over 16-bit digits keeps every Barrett input below 2^(k+16), which
  // is inside the 2^(2k) range of mu because q > 2^16. The top digit is
  // already below q. One reduction runs per limb, and a limb takes at least
  // 64 read cycles, so the 19 cycles here are never on the critical path.
  localparam int unsigned DigitW = 16;
  localparam int unsigned Digits = CsumW / DigitW;
  localparam int unsigned XW = WordW + DigitW;
  localparam int unsigned AW = DigitW + 1;
  localparam int unsigned PW = AW + WordW + 1;
  localparam int unsigned TqPartW = AW + DigitW;
  localparam int unsigned RW = WordW + 3;
  localparam int unsigned DigitCW = $clog2(Digits);

  typedef enum logic [2:0] {
    PhIdle  = 3'd0,
    PhShift = 3'd1,
    PhMu    = 3'd2,
    PhQuot  = 3'd3,
    PhTq    = 3'd4,
    PhDiff  = 3'd5,
    PhFix   = 3'd6
  } phase_e;

  phase_e              phase_q;
  logic [DigitCW-1:0]  digit_q;
  logic [CsumW-1:0]    sum_q;
  logic [WordW-1:0]    q_q;
  logic [WordW:0]      mu_q;
  logic [5:0]          k_q;
  logic [XW-1:0]       x_q;
  logic [AW-1:0]       a_q;
  logic [PW-1:0]       mu_lo_q;
  logic [PW-1:0]       mu_hi_q;
  logic [AW-1:0]       t_q;
  logic [TqPartW-1:0]  tq_lo_q;
  logic [TqPartW-1:0]  tq_hi_q;
  logic [RW-1:0]       diff_q;
  logic [WordW-1:0]    r_q;
  logic [PW-1:0]       prod;
  logic [RW-1:0]       less_q;
  logic [RW-1:0]       less_2q;
  logic [XW-1:0]       x_next;

  assign prod    = mu_lo_q + (mu_hi_q << DigitW);
  assign less_q  = diff_q - RW'(q_q);
  assign less_2q = diff_q - (RW'(q_q) << 1);
  assign x_next  = {r_q, sum_q[DigitW*32'(digit_q) +: DigitW]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhIdle;
      digit_q <= '0;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      unique case (phase_q)
        PhIdle: begin
          if (start_i) begin
            phase_q <= PhShift;
            digit_q <= DigitCW'(Digits - 2);
          end
        end
        PhShift: phase_q <= PhMu;
        PhMu:    phase_q <= PhQuot;
        PhQuot:  phase_q <= PhTq;
        PhTq:    phase_q <= PhDiff;
        PhDiff:  phase_q <= PhFix;
        PhFix: begin
          if (digit_q == '0) begin
            phase_q <= PhIdle;
            done_o  <= 1'b1;
          end else begin
            phase_q <= PhShift;
            digit_q <= digit_q - 1'b1;
          end
        end
        default: phase_q <= PhIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (phase_q)
      PhIdle: begin
        if (start_i) begin
          sum_q <= sum_i;
          q_q   <= q_i;
          mu_q  <= mu_i;
          k_q   <= k_i;
          r_q   <= WordW'(sum_i[CsumW-1-:DigitW]);
        end
      end
      PhShift: begin
        x_q <= x_next;
        a_q <= AW'(x_next >> (k_q - 1'b1));
      end
      PhMu: begin
        mu_lo_q <= PW'(a_q) * PW'(mu_q[DigitW-1:0]);
        mu_hi_q <= PW'(a_q) * PW'(mu_q[WordW:DigitW]);
      end
      PhQuot: t_q <= AW'(prod >> (k_q + 1'b1));
      PhTq: begin
        tq_lo_q <= TqPartW'(t_q) * TqPartW'(q_q[DigitW-1:0]);
        tq_hi_q <= TqPartW'(t_q) * TqPartW'(q_q[WordW-1:DigitW]);
      end
      PhDiff: diff_q <= RW'(x_q - XW'(tq_lo_q) - (XW'(tq_hi_q) << DigitW));
      PhFix: begin
        if (!less_2q[RW-1]) begin
          r_q <= WordW'(less_2q);
        end else if (!less_q[RW-1]) begin
          r_q <= WordW'(less_q);
        end else begin
          r_q <= WordW'(diff_q);
        end
      end
      default: ;
    endcase
  end

  assign busy_o = (phase_q != PhIdle);
  assign r_o    = r_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_start_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> phase_q == PhIdle);

  a_modulus: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> q_i[0] && (q_i > 32'h0001_0000) && (k_i > 6'd16) && (k_i <= 6'd32));

  a_top_digit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> WordW'(sum_i[CsumW-1-:DigitW]) < q_i);

  a_barrett_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == PhFix |-> diff_q < 3 * RW'(q_q));

  a_result: assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |-> r_q < q_q);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule

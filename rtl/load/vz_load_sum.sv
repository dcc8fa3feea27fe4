// =============================================================================
// vz_load_sum.sv : per-beat range check and checksum contribution
// =============================================================================

module vz_load_sum
  import vz_pkg::*;
  import vz_load_pkg::*;
#(
  parameter type         in_t        = load_sum_in_t,
  parameter type         range_t     = load_range_t,
  parameter type         contrib_t   = load_contrib_t,
  parameter int unsigned EntryBits   = EntryW,
  parameter int unsigned PosBits     = PosW,
  parameter int unsigned ContribBits = ContribW
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  input  in_t              in_i,
  input  logic [WordW-1:0] q_i,

  output range_t           range_o,
  output contrib_t         contrib_o
);

  // The contribution of a beat whose first word is limb word 16*pos is
  // sum over k of (16*pos + k + 1) * x[k] = 16*pos*S + T, with S the beat sum
  // and T the in-beat weighted sum. T is built as a tree in which a right
  // half of m words adds m times its plain sum.
  // verilog_format: off
  localparam int unsigned S1W = WordW + 1;
  localparam int unsigned T1W = WordW + 2;
  localparam int unsigned S2W = WordW + 2;
  localparam int unsigned T2W = WordW + 4;
  localparam int unsigned S3W = WordW + 3;
  localparam int unsigned T3W = WordW + 6;
  localparam int unsigned HalfW = BeatSumW / 2;
  localparam int unsigned PartW = PosBits + HalfW;
  // verilog_format: on

  typedef struct packed {
    logic                 valid;
    logic [EntryBits-1:0] entry;
    logic [PosBits-1:0]   pos;
  } meta_t;

  logic [BeatWords-1:0][WordW-1:0] word;

  assign word = in_i.data;

  // ===========================================================================
  // Range check and word pairs
  // ===========================================================================

  meta_t                 m1_q;
  logic [7:0][S1W-1:0]   s1_q;
  logic [7:0][T1W-1:0]   t1_q;
  logic [BeatWords-1:0]  over;

  for (genvar k = 0; k < BeatWords; k++) begin : gen_range
    assign over[k] = (word[k] >= q_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_o <= '0;
      m1_q    <= '0;
    end else begin
      range_o.valid <= in_i.valid;
      range_o.entry <= in_i.entry;
      range_o.bad   <= |over;
      m1_q.valid    <= in_i.valid;
      m1_q.entry    <= in_i.entry;
      m1_q.pos      <= in_i.pos;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 8; i++) begin
      s1_q[i] <= S1W'(word[2*i]) + S1W'(word[2*i+1]);
      t1_q[i] <= T1W'(word[2*i]) + (T1W'(word[2*i+1]) << 1);
    end
  end

  // ===========================================================================
  // Sum tree
  // ===========================================================================

  meta_t               m2_q;
  meta_t               m3_q;
  meta_t               m4_q;
  logic [3:0][S2W-1:0] s2_q;
  logic [3:0][T2W-1:0] t2_q;
  logic [1:0][S3W-1:0] s3_q;
  logic [1:0][T3W-1:0] t3_q;
  logic [BeatSumW-1:0] s4_q;
  logic [BeatWsumW-1:0] t4_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 4; i++) begin
      s2_q[i] <= S2W'(s1_q[2*i]) + S2W'(s1_q[2*i+1]);
      t2_q[i] <= T2W'(t1_q[2*i]) + T2W'(t1_q[2*i+1]) + (T2W'(s1_q[2*i+1]) << 1);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      s3_q[i] <= S3W'(s2_q[2*i]) + S3W'(s2_q[2*i+1]);
      t3_q[i] <= T3W'(t2_q[2*i]) + T3W'(t2_q[2*i+1]) + (T3W'(s2_q[2*i+1]) << 2);
    end
    s4_q <= BeatSumW'(s3_q[0]) + BeatSumW'(s3_q[1]);
    t4_q <= BeatWsumW'(t3_q[0]) + BeatWsumW'(t3_q[1]) + (BeatWsumW'(s3_q[1]) << 3);
  end

  // ===========================================================================
  // Position weight
  // ===========================================================================

  logic                 m5_valid_q;
  logic [EntryBits-1:0] m5_entry_q;
  logic [PartW-1:0]     part_lo_q;
  logic [PartW-1:0]     part_hi_q;
  logic [BeatWsumW-1:0] t5_q;

  always_ff @(posedge clk_i) begin
    part_lo_q <= PartW'(m4_q.pos) * PartW'(s4_q[HalfW-1:0]);
    part_hi_q <= PartW'(m4_q.pos) * PartW'(s4_q[BeatSumW-1:HalfW]);
    t5_q      <= t4_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_q       <= '0;
      m3_q       <= '0;
      m4_q       <= '0;
      m5_valid_q <= 1'b0;
      m5_entry_q <= '0;
      contrib_o  <= '0;
    end else begin
      m2_q            <= m1_q;
      m3_q            <= m2_q;
      m4_q            <= m3_q;
      m5_valid_q      <= m4_q.valid;
      m5_entry_q      <= m4_q.entry;
      contrib_o.valid <= m5_valid_q;
      contrib_o.entry <= m5_entry_q;
      contrib_o.value <= ((ContribBits'(part_hi_q) << (HalfW + BeatIdxW)) +
                          (ContribBits'(part_lo_q) << BeatIdxW)) + ContribBits'(t5_q);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(in_i.valid));

  a_data_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_i.valid |-> !$isunknown({in_i.entry, in_i.pos, q_i}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule

// =============================================================================
// vz_store_csum_tree.sv : weighted sum of one data beat
// =============================================================================

// Word o of the beat at limb beat index i is limb word 16*i + o, weight
// 16*i + o + 1. Nodes carry the plain sum s and the in-beat weighted sum w;
// joining a right node at distance d adds d*s_right. The beat then gives
// (16*i + 1)*S + W.
module vz_store_csum_tree
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  input  logic                                  in_valid_i,
  input  logic [BeatWords-1:0][WordW-1:0]       in_words_i,
  input  logic [BeatIdxW-1:0]                   in_index_i,
  input  logic [AccW-1:0]                       in_acc_i,

  output logic                                  out_valid_o,
  output logic [CsumW-1:0]                      out_sum_o,
  output logic [AccW-1:0]                       out_acc_o
);

  localparam int unsigned Stages = 6;
  localparam int unsigned N2 = BeatWords / 4;
  localparam int unsigned N3 = BeatWords / 8;
  localparam int unsigned S2W = WordW + 2;
  localparam int unsigned W2W = WordW + 3;
  localparam int unsigned S3W = WordW + 3;
  localparam int unsigned W3W = WordW + 5;
  localparam int unsigned GW = WordW + 4;
  localparam int unsigned WW = WordW + 7;
  localparam int unsigned PartW = 18;
  localparam int unsigned PpW = BeatIdxW + PartW;
  localparam int unsigned ProdW = BeatIdxW + GW;

  logic [WordW-1:0] words[BeatWords];

  always_comb begin
    for (int o = 0; o < BeatWords; o++) begin
      words[o] = in_words_i[o];
    end
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic [Stages-1:0]   valid_q;
  logic [AccW-1:0]     acc_q   [Stages];
  logic [BeatIdxW-1:0] index_q [Stages-3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q[0]   <= in_acc_i;
    index_q[0] <= in_index_i;
    for (int s = 1; s < Stages; s++) begin
      acc_q[s] <= acc_q[s-1];
    end
    for (int s = 1; s < Stages - 3; s++) begin
      index_q[s] <= index_q[s-1];
    end
  end

  // ===========================================================================
  // Stage 1: quads of words
  // ===========================================================================

  logic [S2W-1:0] s2_q [N2];
  logic [W2W-1:0] w2_q [N2];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N2; i++) begin
      s2_q[i] <= (S2W'(words[4*i]) + S2W'(words[4*i+1])) +
                 (S2W'(words[4*i+2]) + S2W'(words[4*i+3]));
      w2_q[i] <= (W2W'(words[4*i+1]) + W2W'(words[4*i+3])) +
                 ((W2W'(words[4*i+2]) + W2W'(words[4*i+3])) << 1);
    end
  end

  // ===========================================================================
  // Stages 2 and 3: joins at distance 4 and 8
  // ===========================================================================

  logic [S3W-1:0] s3_q [N3];
  logic [W3W-1:0] w3_q [N3];
  logic [GW-1:0]  g_q;
  logic [WW-1:0]  w_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N3; i++) begin
      s3_q[i] <= S3W'(s2_q[2*i]) + S3W'(s2_q[2*i+1]);
      w3_q[i] <= W3W'(w2_q[2*i]) + W3W'(w2_q[2*i+1]) + (W3W'(s2_q[2*i+1]) << 2);
    end
    g_q <= GW'(s3_q[0]) + GW'(s3_q[1]);
    w_q <= WW'(w3_q[0]) + WW'(w3_q[1]) + (WW'(s3_q[1]) << 3);
  end

  // ===========================================================================
  // Stages 4 to 6: (16*index + 1)*G + W
  // ===========================================================================

  logic [PpW-1:0]   pp0_q;
  logic [PpW-1:0]   pp1_q;
  logic [WW:0]      gw4_q;
  logic [ProdW-1:0] prod_q;
  logic [WW:0]      gw5_q;
  logic [CsumW-1:0] sum_q;
  logic [BeatIdxW-1:0] index3;

  assign index3 = index_q[Stages-4];

  always_ff @(posedge clk_i) begin
    pp0_q  <= PpW'(index3) * PpW'(g_q[PartW-1:0]);
    pp1_q  <= PpW'(index3) * PpW'(g_q[GW-1:PartW]);
    gw4_q  <= (WW + 1)'(g_q) + (WW + 1)'(w_q);
    prod_q <= ProdW'(pp0_q) + (ProdW'(pp1_q) << PartW);
    gw5_q  <= gw4_q;
    sum_q  <= (CsumW'(prod_q) << 4) + CsumW'(gw5_q);
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_sum_o   = sum_q;
  assign out_acc_o   = acc_q[Stages-1];

endmodule

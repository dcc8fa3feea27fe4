// =============================================================================
// asap7_seq.v : ASAP7 flip-flop models without UDP tables
// =============================================================================

// Verilator cannot read the UDP tables of the platform's sequential models,
// and the flow's own replacement covers only the flip-flops without reset.

module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) begin
      QN <= 1'b1;
    end else if (!SETN) begin
      QN <= 1'b0;
    end else begin
      QN <= ~D;
    end
  end

endmodule

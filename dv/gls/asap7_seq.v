// =============================================================================
// asap7_seq.v : ASAP7 flip-flop models without UDP tables
// =============================================================================

// The platform's sequential models are built from UDP tables, which the
// simulator cannot read, and the flow's own replacement covers only the
// flip-flops with an inverted output and no reset.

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

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

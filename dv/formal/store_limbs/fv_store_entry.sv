// =============================================================================
// fv_store_entry.sv : outstanding bursts of one tracked limb entry
// =============================================================================

module fv_store_entry
  import vz_pkg::*;
  import vz_store_pkg::*;
#(
  localparam int unsigned DoneW = $clog2(AxiPorts + 1)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // tracked entry and the issue stage's entry events
  input  logic      [    EntW-1:0]     ent_i,
  input  st_alloc_t                    alloc_i,
  input  logic                         inc_valid_i,
  input  logic      [    EntW-1:0]     inc_ent_i,
  input  st_close_t                    close_i,
  input  st_bdone_t [AxiPorts-1:0]     bdone_i,

  // events of the tracked entry
  output logic                         alloc_o,
  output logic                         inc_o,
  output logic                         close_o,
  output logic      [   DoneW-1:0]     done_o,

  // open from allocation to close, and writes from burst issue to response
  output logic                         open_o,
  output logic      [    JobW-1:0]     job_o,
  output logic      [AttemptW-1:0]     attempt_o,
  output logic      [LimbCntW-1:0]     out_o
);

  assign alloc_o = alloc_i.valid && (alloc_i.ent == ent_i);
  assign inc_o   = inc_valid_i && (inc_ent_i == ent_i);
  assign close_o = close_i.valid && (close_i.ent == ent_i);

  always_comb begin
    done_o = '0;
    for (int p = 0; p < AxiPorts; p++) begin
      done_o = done_o + DoneW'(bdone_i[p].valid && (bdone_i[p].kind != KindCpl) &&
                               (bdone_i[p].ent == ent_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_o    <= 1'b0;
      job_o     <= '0;
      attempt_o <= '0;
      out_o     <= '0;
    end else begin
      out_o <= out_o + LimbCntW'(inc_o) - LimbCntW'(done_o);
      if (alloc_o) begin
        open_o    <= 1'b1;
        job_o     <= alloc_i.job;
        attempt_o <= alloc_i.attempt;
      end else if (close_o) begin
        open_o <= 1'b0;
      end
    end
  end

endmodule

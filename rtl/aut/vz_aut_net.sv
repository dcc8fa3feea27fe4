// =============================================================================
// vz_aut_net.sv : pipelined in-row permutation network of fixed levels
// =============================================================================

// The selects of a row enter with its data and move down the pipeline with
// it, so every row takes its own permutation. The input is not registered.
module vz_aut_net
  import vz_pkg::*;
  import vz_aut_pkg::*;
#(
  parameter int unsigned Width    = WordW,
  parameter levels_t     Levels   = WordLevels,
  parameter sel_t        RegAfter = WordRegAfter
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                        valid_i,
  input logic [Lanes-1:0][Width-1:0] data_i,
  input sel_t                        sel_i,

  output logic                        valid_o,
  output logic [Lanes-1:0][Width-1:0] data_o
);

  typedef logic [Lanes-1:0][Width-1:0] row_t;

  if (!RegAfter[NumLevels-1]) begin : gen_out_check
    $error("vz_aut_net: the output must be registered");
  end

  // ===========================================================================
  // Levels
  // ===========================================================================

  row_t lv_data [NumLevels+1];
  logic lv_valid[NumLevels+1];
  sel_t lv_sel  [NumLevels+1];

  assign lv_data[0]  = data_i;
  assign lv_valid[0] = valid_i;
  assign lv_sel[0]   = sel_i;

  for (genvar l = 0; l < NumLevels; l++) begin : gen_level
    row_t mux;

    for (genvar t = 0; t < Lanes; t++) begin : gen_lane
      localparam int unsigned Src = level_src(Levels[l], t);
      assign mux[t] = lv_sel[l][l] ? lv_data[l][Src] : lv_data[l][t];
    end

    if (RegAfter[l]) begin : gen_reg
      logic valid_q;
      row_t data_q;
      sel_t sel_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= lv_valid[l];
        end
      end

      always_ff @(posedge clk_i) begin
        if (lv_valid[l]) begin
          data_q <= mux;
          sel_q  <= lv_sel[l];
        end
      end

      assign lv_data[l+1]  = data_q;
      assign lv_valid[l+1] = valid_q;
      assign lv_sel[l+1]   = sel_q;
    end else begin : gen_wire
      assign lv_data[l+1]  = mux;
      assign lv_valid[l+1] = lv_valid[l];
      assign lv_sel[l+1]   = lv_sel[l];
    end
  end

  assign valid_o = lv_valid[NumLevels];
  assign data_o  = lv_data[NumLevels];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  a_sel_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(sel_i));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// =============================================================================
// vz_ntt_rdpath.sv : read data from banks to butterfly lanes
// =============================================================================

// Banks are first gathered per word group (the group's quarter is swapped
// back), then each lane picks its word of the group by the read pattern:
//   quad  lane 4l+k <- group k,  offset {c[0], l}
//   half  lane 4l+k <- group k0, offset {l, k1}
//   row   lane 4l+k <- group l3, offset {l[2:0], k0, k1}
module vz_ntt_rdpath
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // response with the beat it belongs to
  input spad_rd_rsp_t                              rsp_i,
  // the pattern and the beat's bit 0 select the lanes
  /* verilator lint_off UNUSEDSIGNAL */
  input beat_t                                     beat_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic         [Quarters-1:0][QuarterW-1:0] quarter_i,

  // one cycle after the response
  output logic poison_o,

  // three cycles after the response
  output logic               valid_o,
  output rword_t [Lanes-1:0] data_o
);

  typedef logic [QuarterSize-1:0][WordW-1:0] group_words_t;

  // ===========================================================================
  // Gather groups
  // ===========================================================================

  logic                                         gather_valid_q;
  pattern_e                                     gather_pattern_q;
  logic                                         gather_c0_q;
  group_words_t [Quarters-1:0]                  gather_data_q;
  logic         [Quarters-1:0][QuarterSize-1:0] gather_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_valid_q <= 1'b0;
    end else begin
      gather_valid_q <= rsp_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_i.valid) begin
      gather_pattern_q <= rd_pattern(beat_i.single, beat_i.inv);
      gather_c0_q      <= beat_i.beat[0];
      for (int unsigned g = 0; g < Quarters; g++) begin
        for (int unsigned b = 0; b < QuarterSize; b++) begin
          gather_data_q[g][b]   <= rsp_i.data[{quarter_i[g], OffsetW'(b)}];
          gather_poison_q[g][b] <= rsp_i.poison[{quarter_i[g], OffsetW'(b)}];
        end
      end
    end
  end

  // ===========================================================================
  // Lane select
  // ===========================================================================

  logic [Lanes-1:0][WordW-1:0] lane_word;
  logic [Lanes-1:0]            lane_poison;

  for (genvar n = 0; n < Lanes; n++) begin : gen_lane
    localparam int unsigned L = n / 4;
    localparam int unsigned K0 = n % 2;
    localparam int unsigned K1 = (n / 2) % 2;
    localparam int unsigned K = n % 4;

    localparam int unsigned HalfGroup = K0;
    localparam int unsigned HalfOff = 2 * L + K1;
    localparam int unsigned RowGroup = L / 8;
    localparam int unsigned RowOff = 4 * (L % 8) + 2 * K0 + K1;

    always_comb begin
      unique case (gather_pattern_q)
        PatQuad: begin
          lane_word[n]   = gather_data_q[K][{gather_c0_q, 4'(L)}];
          lane_poison[n] = gather_poison_q[K][{gather_c0_q, 4'(L)}];
        end
        PatHalf: begin
          lane_word[n]   = gather_data_q[HalfGroup][HalfOff];
          lane_poison[n] = gather_poison_q[HalfGroup][HalfOff];
        end
        default: begin
          lane_word[n]   = gather_data_q[RowGroup][RowOff];
          lane_poison[n] = gather_poison_q[RowGroup][RowOff];
        end
      endcase
    end
  end

  logic                        lane_valid_q;
  logic                        poison_q;
  logic [Lanes-1:0][WordW-1:0] lane_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
      poison_q     <= 1'b0;
    end else begin
      lane_valid_q <= gather_valid_q;
      poison_q     <= gather_valid_q && (|lane_poison);
    end
  end

  always_ff @(posedge clk_i) begin
    if (gather_valid_q) begin
      lane_word_q <= lane_word;
    end
  end

  assign poison_o = poison_q;

  // ===========================================================================
  // Residues
  // ===========================================================================

  logic               res_valid_q;
  rword_t [Lanes-1:0] res_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= lane_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid_q) begin
      for (int unsigned n = 0; n < Lanes; n++) begin
        res_data_q[n] <= '{value: lane_word_q[n], res: vz_res127(lane_word_q[n])};
      end
    end
  end

  assign valid_o = res_valid_q;
  assign data_o  = res_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rsp_i.valid));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_i.valid |-> ##RdStages valid_o);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

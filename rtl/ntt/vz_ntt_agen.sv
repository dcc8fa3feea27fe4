// =============================================================================
// vz_ntt_agen.sv : NTT beat addresses, bank quarters and rows
// =============================================================================

// A beat touches up to four groups of words, each inside one 32-bank quarter.
// Group g starts at slot*N + offset(beat) + g*stride, where the three fields
// occupy disjoint bits, and the skew of that start address picks the quarter.
module vz_ntt_agen
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic     [   PageW-1:0] region_i,
  input logic     [RelAddrW-1:0] slot_base_i,
  input logic     [   LogNW-1:0] log_n_i,
  input pattern_e                pattern_i,
  input logic     [   BeatW-1:0] beat_i,

  // per group
  output logic [Quarters-1:0]               group_valid_o,
  output logic [Quarters-1:0][QuarterW-1:0] group_quarter_o,

  // per physical quarter
  output logic [Quarters-1:0][QuarterW-1:0] quarter_group_o,
  output logic [NumBanks-1:0]               bank_en_o,
  output logic [NumBanks-1:0][SpadRowW-1:0] bank_row_o
);

  logic [RelAddrW-1:0]               offset;
  logic [Quarters-1:0][RelAddrW-1:0] group_addr;
  logic [Quarters-1:0][SpadRowW-1:0] group_row;
  logic [Quarters-1:0][   BankW-1:0] group_bank;
  logic [Quarters-1:0][Quarters-1:0] hit;
  logic [Quarters-1:0]               quarter_en;
  logic [Quarters-1:0][SpadRowW-1:0] quarter_row;


  // ===========================================================================
  // Group start addresses
  // ===========================================================================

  always_comb begin
    offset = '0;
    unique case (pattern_i)
      PatQuad: offset = RelAddrW'(beat_i) << 4;
      PatRow:  offset = RelAddrW'(beat_i) << 6;
      default: offset = RelAddrW'(beat_i) << 5;
    endcase
  end

  for (genvar g = 0; g < Quarters; g++) begin : gen_group
    logic [RelAddrW-1:0] stride;

    always_comb begin
      stride = '0;
      unique case (pattern_i)
        PatQuad: stride = RelAddrW'(g) << (log_n_i - LogNW'(2));
        PatRow:  stride = RelAddrW'(g) << 5;
        default: stride = RelAddrW'(g) << (log_n_i - 1'b1);
      endcase
    end

    assign group_valid_o[g]   = (pattern_i == PatQuad) || (g < 2);
    assign group_addr[g]      = slot_base_i | offset | stride;
    assign group_bank[g]      = vz_skew_bank(group_addr[g]);
    assign group_row[g]       = vz_spad_row(region_i, group_addr[g]);
    assign group_quarter_o[g] = group_bank[g][BankW-1-:QuarterW];
  end

  // ===========================================================================
  // Physical quarters
  // ===========================================================================

  always_comb begin
    for (int unsigned quarter = 0; quarter < Quarters; quarter++) begin
      quarter_en[quarter]      = 1'b0;
      quarter_row[quarter]     = '0;
      quarter_group_o[quarter] = '0;
      for (int unsigned g = 0; g < Quarters; g++) begin
        hit[quarter][g] = group_valid_o[g] && (group_quarter_o[g] == QuarterW'(quarter));
        if (hit[quarter][g]) begin
          quarter_en[quarter]      = 1'b1;
          quarter_row[quarter]     = quarter_row[quarter] | group_row[g];
          quarter_group_o[quarter] = quarter_group_o[quarter] | QuarterW'(g);
        end
      end
    end
  end

  // a quad group covers the half of its quarter named by the beat's bit 0
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    localparam int unsigned Quarter = b / QuarterSize;
    localparam logic Half = 1'((b % QuarterSize) / (QuarterSize / 2));

    assign bank_en_o[b]  = quarter_en[Quarter] && ((pattern_i != PatQuad) || (beat_i[0] == Half));
    assign bank_row_o[b] = quarter_row[Quarter];
  end

endmodule

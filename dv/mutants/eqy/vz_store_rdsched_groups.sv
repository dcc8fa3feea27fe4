// =============================================================================
// vz_store_rdsched_groups.sv : read scheduler with one data port per group
// =============================================================================

module vz_store_rdsched_groups
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic         [AxiPorts-1:0][SpadGroups-1:0] rd_valid_i,
  input  st_rdreq_t    [AxiPorts-1:0][SpadGroups-1:0] rd_req_i,
  output logic         [AxiPorts-1:0][SpadGroups-1:0] rd_take_o,
  output spad_rd_req_t                             spad_rd_req_o,
  input  logic         [SpadGroups-1:0]            spad_rd_gnt_i,
  input  logic                                     spad_rd_block_i,
  input  spad_rd_rsp_t                             spad_rd_rsp_i,
  output logic         [SpadGroups-1:0]            land_valid_o,
  output st_rdtag_t    [SpadGroups-1:0]            land_tag_o,
  output logic         [AxiDataW-1:0]              land_group0_data_o,
  output logic         [AxiDataW-1:0]              land_group1_data_o,
  output logic         [AxiDataW-1:0]              land_group2_data_o,
  output logic         [AxiDataW-1:0]              land_group3_data_o,
  output logic         [AxiDataW-1:0]              land_group4_data_o,
  output logic         [AxiDataW-1:0]              land_group5_data_o,
  output logic         [AxiDataW-1:0]              land_group6_data_o,
  output logic         [AxiDataW-1:0]              land_group7_data_o,
  output logic         [SpadGroups-1:0]            land_poison_o,
  output logic         [NumJobs-1:0]               refused_o,
  output logic         [NumJobs-1:0]               granted_o
);

  logic [SpadGroups-1:0][AxiDataW-1:0] land_data;

  // the data ports below cover exactly eight groups
  if (SpadGroups != 8) begin : g_group_count
    $error("vz_store_rdsched_groups has a data port for each of eight groups");
  end

  vz_store_rdsched u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd_valid_i      (rd_valid_i),
    .rd_req_i        (rd_req_i),
    .rd_take_o       (rd_take_o),
    .spad_rd_req_o   (spad_rd_req_o),
    .spad_rd_gnt_i   (spad_rd_gnt_i),
    .spad_rd_block_i (spad_rd_block_i),
    .spad_rd_rsp_i   (spad_rd_rsp_i),
    .land_valid_o    (land_valid_o),
    .land_tag_o      (land_tag_o),
    .land_data_o     (land_data),
    .land_poison_o   (land_poison_o),
    .refused_o       (refused_o),
    .granted_o       (granted_o)
  );

  assign land_group0_data_o = land_data[0];
  assign land_group1_data_o = land_data[1];
  assign land_group2_data_o = land_data[2];
  assign land_group3_data_o = land_data[3];
  assign land_group4_data_o = land_data[4];
  assign land_group5_data_o = land_data[5];
  assign land_group6_data_o = land_data[6];
  assign land_group7_data_o = land_data[7];

endmodule

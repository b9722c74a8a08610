// Reduced one-branch build of the top level

module sdf_top_reduced (
  input logic clk,
  input logic rst_n,
  // Carrier inputs
  input logic [0:0][sdf_pkg::NUM_CARRIERS-1:0][sdf_pkg::DATA_W-1:0] s_axis_tdata,
  input logic [0:0][sdf_pkg::NUM_CARRIERS-1:0] s_axis_tvalid,
  output logic [0:0][sdf_pkg::NUM_CARRIERS-1:0] s_axis_tready,
  // DAC outputs
  output logic [0:0][1:0][sdf_pkg::DATA_W-1:0] dac_data,
  output logic [0:0] dac_valid,
  // Observation path
  input logic [1:0][sdf_pkg::DATA_W-1:0] obs_data,
  input logic obs_valid,
  output logic [0:0] obs_sw_sel,
  output logic obs_sw_strobe,
  // APB4 slave
  input logic [sdf_pnr_pkg::CFG_REDUCED.apb_addr_w-1:0] paddr,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [sdf_pkg::DATA_W-1:0] pwdata,
  input logic [3:0] pstrb,
  input logic [2:0] pprot,
  output logic pready,
  output logic [sdf_pkg::DATA_W-1:0] prdata,
  output logic pslverr,
  // Interrupts
  output logic [0:0] irq
);

  sdf_top #(
    .CFG(sdf_pnr_pkg::CFG_REDUCED)
  ) u_top (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .dac_data     (dac_data),
    .dac_valid    (dac_valid),
    .obs_data     (obs_data),
    .obs_valid    (obs_valid),
    .obs_sw_sel   (obs_sw_sel),
    .obs_sw_strobe(obs_sw_strobe),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .pready       (pready),
    .prdata       (prdata),
    .pslverr      (pslverr),
    .irq          (irq)
  );

endmodule

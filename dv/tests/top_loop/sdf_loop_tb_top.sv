// Top level with a chosen basis limit

module sdf_loop_tb_top #(
    parameter int unsigned NUM_BRANCHES = 1,
    parameter int unsigned MAX_BASIS = 40,
    localparam int unsigned NC = sdf_pkg::NUM_CARRIERS,
    localparam int unsigned DW = sdf_pkg::DATA_W,
    localparam int unsigned SW = (NUM_BRANCHES > 1) ? $clog2(NUM_BRANCHES) : 1,
    localparam int unsigned AW = sdf_pkg::CFG_DEFAULT.apb_addr_w
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [NUM_BRANCHES-1:0][NC-1:0][DW-1:0] s_axis_tdata,
    input  logic [NUM_BRANCHES-1:0][NC-1:0]         s_axis_tvalid,
    output logic [NUM_BRANCHES-1:0][NC-1:0]         s_axis_tready,
    output logic [NUM_BRANCHES-1:0][   1:0][DW-1:0] dac_data,
    output logic [NUM_BRANCHES-1:0]                 dac_valid,
    input  logic [             1:0][DW-1:0]         obs_data,
    input  logic                                    obs_valid,
    output logic [          SW-1:0]                 obs_sw_sel,
    output logic                                    obs_sw_strobe,
    input  logic [          AW-1:0]                 paddr,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic [          DW-1:0]                 pwdata,
    input  logic [             3:0]                 pstrb,
    input  logic [             2:0]                 pprot,
    output logic                                    pready,
    output logic [          DW-1:0]                 prdata,
    output logic                                    pslverr,
    output logic [NUM_BRANCHES-1:0]                 irq
);

  // Override the branch count and basis limit of the default build
  function automatic sdf_pkg::cfg_t build_cfg(int unsigned branches, int unsigned basis);
    sdf_pkg::cfg_t cfg;
    cfg = sdf_pkg::CFG_DEFAULT;
    cfg.num_branches = branches;
    cfg.max_basis = basis;
    return cfg;
  endfunction

  localparam sdf_pkg::cfg_t CFG = build_cfg(NUM_BRANCHES, MAX_BASIS);

  sdf_top #(
      .CFG(CFG)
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

// Layout job configurations

package sdf_pnr_pkg;

  // Engine at one branch, 8 basis terms, 1,024-sample captures and 2 MAC lanes
  localparam sdf_pkg::cfg_t CFG_REDUCED = '{
      num_branches: 1,
      num_carriers: sdf_pkg::NUM_CARRIERS,
      num_cfr_stages: sdf_pkg::NUM_CFR_STAGES,
      num_cpg: sdf_pkg::NUM_CPG,
      pulse_span: sdf_pkg::PULSE_SPAN,
      dpd_terms: sdf_pkg::DPD_TERMS,
      mem_depth: sdf_pkg::MEM_DEPTH,
      lut_entries: sdf_pkg::LUT_ENTRIES,
      max_basis: 8,
      max_capture: 1024,
      mac_lanes: 2,
      apb_addr_w: sdf_pkg::CFG_DEFAULT.apb_addr_w
  };

endpackage

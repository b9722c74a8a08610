// Job sequencer test wrapper

module sdf_job_seq_tb #(
    localparam sdf_pkg::cfg_t CFG = sdf_pkg::CFG_DEFAULT,
    localparam int unsigned   NB  = CFG.num_branches,
    localparam int unsigned   SW  = (CFG.num_branches > 1) ? $clog2(CFG.num_branches) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    // Settings
    input  logic [NB-1:0]       enable,
    input  logic [  19:0]       slot_len,
    input  logic [  15:0]       settle,
    input  logic [  12:0]       capture_words,
    input  logic [   5:0]       basis_count,
    input  logic [NB-1:0]       held_probe,
    // Scheduler
    output logic                decide,
    output logic [   3:0]       request,
    input  logic                sched_valid,
    input  logic                sched_grant,
    input  logic [   1:0]       sched_branch,
    // Units, in the order capture, align, accum, solver, build
    output logic [   5:0]       slot_basis_count,
    output logic [   4:0]       unit_start,
    output logic [   4:0]       unit_cancel,
    output logic [   4:0][ 1:0] start_branch,
    output logic [   4:0]       start_buffer,
    output logic [   4:0][12:0] start_words,
    output logic [   1:0]       solver_op,
    output logic [   1:0]       build_op,
    input  logic [   4:0]       unit_done,
    input  logic [   4:0][ 3:0] unit_outcome,
    // Capture buffers
    output logic                consume,
    output logic                retire,
    output logic                cap_buffer,
    input  logic [   1:0][ 2:0] cap_state,
    // Branches
    input  logic [NB-1:0]       build_request,
    input  logic [NB-1:0]       swap_busy,
    input  logic [NB-1:0]       tripped,
    input  logic [NB-1:0]       soft_reset,
    input  logic [NB-1:0]       coef_valid,
    input  logic [NB-1:0]       compare_pending,
    // Results
    input  logic [  11:0]       delay_eighths,
    input  logic                align_ambiguous,
    input  logic [  49:0]       x_energy,
    input  logic [  49:0]       e_energy,
    input  logic [  31:0]       normalized_error,
    input  logic [   9:0]       build_clamped,
    // Sequencer outputs
    output logic [NB-1:0]       engine_own,
    output logic [NB-1:0]       bank_swap,
    output logic [NB-1:0]       bank_rollback,
    output logic [NB-1:0][ 3:0] rb_outcome,
    output logic [NB-1:0][15:0] rb_count,
    output logic [NB-1:0][ 9:0] rb_clamped,
    output logic [NB-1:0][11:0] rb_delay,
    output logic [NB-1:0][49:0] rb_x_energy,
    output logic [NB-1:0][49:0] rb_e_energy,
    output logic [NB-1:0][31:0] rb_nerr,
    output logic [NB-1:0]       rb_build_busy,
    output logic [NB-1:0]       evt_outcome,
    output logic [NB-1:0]       evt_swap,
    output logic [NB-1:0]       evt_rollback,
    output logic [NB-1:0]       slot_ok,
    output logic [NB-1:0]       slot_copy,
    output logic [NB-1:0]       end_probe,
    output logic [NB-1:0]       end_solver_diverging,
    output logic                slot_busy,
    output logic [   1:0]       slot_branch,
    output logic [  15:0]       slot_count,
    output logic [SW-1:0]       obs_sw_sel,
    output logic                obs_sw_strobe
);

  import sdf_pkg::*;

  sched_cfg_t sched_cfg;
  cap_cfg_t cap_cfg;
  eng_cfg_t eng_cfg;
  eng_cfg_t slot_cfg;
  eng_cmd_t cmd;
  eng_evt_t evt;
  coef_state_t [NB-1:0] coef_state;
  align_result_t align_result;
  accum_result_t accum_result;
  eng_bank_cmd_t [NB-1:0] bank_cmd;
  eng_branch_stat_t [NB-1:0] readback;
  eng_branch_evt_t [NB-1:0] branch_evt;
  eng_slot_stat_t slot_stat;
  eng_slot_end_t [NB-1:0] slot_end;
  eng_start_t [4:0] starts;
  eng_done_t [4:0] dones;

  // Pack the inputs
  always_comb begin
    sched_cfg = '0;
    sched_cfg.enable = MAX_BRANCHES'(enable);
    sched_cfg.slot_len = slot_len;
    sched_cfg.settle = settle;
    cap_cfg = '0;
    cap_cfg.capture_words = capture_words;
    eng_cfg = '0;
    eng_cfg.basis_count = basis_count;
    eng_cfg.held_probe = MAX_BRANCHES'(held_probe);
    align_result = '0;
    align_result.delay_eighths = delay_eighths;
    align_result.ambiguous = align_ambiguous;
    accum_result = '0;
    accum_result.x_energy = x_energy;
    accum_result.e_energy = e_energy;
    for (int unsigned unit = 0; unit < 5; unit++) begin
      dones[unit].done = unit_done[unit];
      dones[unit].outcome = outcome_e'(unit_outcome[unit]);
    end
    evt = '0;
    evt.sched.valid = sched_valid;
    evt.sched.grant = sched_grant;
    evt.sched.branch = sched_branch;
    evt.capture = dones[0];
    evt.align = dones[1];
    evt.accum = dones[2];
    evt.solver = dones[3];
    evt.build = dones[4];
    evt.build_clamped = build_clamped;
    evt.cap_stat.state[0] = cap_state_e'(cap_state[0]);
    evt.cap_stat.state[1] = cap_state_e'(cap_state[1]);
    for (int unsigned branch = 0; branch < NB; branch++) begin
      coef_state[branch] = '0;
      coef_state[branch].coef_valid = coef_valid[branch];
      coef_state[branch].compare_pending = compare_pending[branch];
    end
  end

  sdf_job_seq #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_cfg       (sched_cfg),
      .cap_cfg         (cap_cfg),
      .eng_cfg         (eng_cfg),
      .slot_cfg        (slot_cfg),
      .cmd             (cmd),
      .evt             (evt),
      .build_request   (build_request),
      .swap_busy       (swap_busy),
      .tripped         (tripped),
      .soft_reset      (soft_reset),
      .coef_state      (coef_state),
      .align_result    (align_result),
      .accum_result    (accum_result),
      .normalized_error(normalized_error),
      .engine_own      (engine_own),
      .bank_cmd        (bank_cmd),
      .readback        (readback),
      .branch_evt      (branch_evt),
      .slot_ok         (slot_ok),
      .slot_end        (slot_end),
      .slot_copy       (slot_copy),
      .slot_stat       (slot_stat),
      .obs_sw_sel      (obs_sw_sel),
      .obs_sw_strobe   (obs_sw_strobe)
  );

  // Unpack the outputs
  assign starts = {cmd.build, cmd.solver, cmd.accum, cmd.align, cmd.capture};
  assign decide = cmd.sched.decide;
  assign request = cmd.sched.request;
  assign solver_op = cmd.solver.op;
  assign build_op = cmd.build.op;
  assign slot_basis_count = slot_cfg.basis_count;
  assign consume = cmd.cap_ctrl.consume;
  assign retire = cmd.cap_ctrl.retire;
  assign cap_buffer = cmd.cap_ctrl.buffer;
  assign slot_busy = slot_stat.busy;
  assign slot_branch = slot_stat.branch;
  assign slot_count = slot_stat.slot_count;

  always_comb begin
    for (int unsigned unit = 0; unit < 5; unit++) begin
      unit_start[unit]   = starts[unit].start;
      unit_cancel[unit]  = starts[unit].cancel;
      start_branch[unit] = starts[unit].branch;
      start_buffer[unit] = starts[unit].buffer;
      start_words[unit]  = starts[unit].capture_words;
    end
    for (int unsigned branch = 0; branch < NB; branch++) begin
      bank_swap[branch] = bank_cmd[branch].swap;
      bank_rollback[branch] = bank_cmd[branch].rollback;
      rb_outcome[branch] = readback[branch].outcome;
      rb_count[branch] = readback[branch].outcome_count;
      rb_clamped[branch] = readback[branch].clamped;
      rb_delay[branch] = readback[branch].align.delay_eighths;
      rb_x_energy[branch] = readback[branch].x_energy;
      rb_e_energy[branch] = readback[branch].e_energy;
      rb_nerr[branch] = readback[branch].normalized_error;
      rb_build_busy[branch] = readback[branch].build_busy;
      evt_outcome[branch] = branch_evt[branch].outcome;
      evt_swap[branch] = branch_evt[branch].swap;
      evt_rollback[branch] = branch_evt[branch].rollback;
      end_probe[branch] = slot_end[branch].probe;
      end_solver_diverging[branch] = slot_end[branch].solver_diverging;
    end
  end

endmodule

// Cover point binds

bind sdf_job_seq sdf_seq_cover #(
    .STEPS   (14),
    .BRANCHES(NB)
) u_seq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .record(go_stop),
    .outcome(record_outcome),
    .step({
      state == ST_STOP,
      state == ST_ROLLBACK_WAIT,
      state == ST_LOAD,
      state == ST_LOAD_WAIT,
      state == ST_READY,
      state == ST_BUILD,
      state == ST_SOLVE,
      state == ST_SOLVE_WAIT,
      state == ST_ACCUM,
      state == ST_ALIGN,
      state == ST_CAPTURE,
      state == ST_SETTLE,
      state == ST_WAIT_BANK,
      state == ST_IDLE
    }),
    .slot_soft_reset(state != ST_IDLE && (soft_reset & branch_hot) != '0),
    .swap_busy(swap_busy)
);

bind sdf_capture sdf_capture_cover u_capture_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .state(state)
);

bind sdf_cfr_alloc sdf_alloc_cover u_alloc_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .request      (request && !clear),
    .request_owner(request_owner),
    .found        (found),
    .take         (take)
);

bind sdf_coef_swap sdf_swap_cover #(
    .KINDS(4)
) u_swap_cover (
    .clk(clk),
    .rst_n(rst_n),
    .kind({
      state == SEQ_ROLLBACK_BYPASS,
      state == SEQ_ROLLBACK_COPY,
      state == SEQ_SWAP_BYPASS,
      state == SEQ_SWAP_COPY
    }),
    .flip(flip)
);

bind sdf_power_protect sdf_trip_cover #(
    .CAUSES(3)
) u_trip_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .cause({refuse_clear, take_trip && mean_hit, take_trip && peak_hit_window})
);

bind sdf_comb_group_limit sdf_trip_cover #(
    .CAUSES(sdf_pkg::NUM_GROUPS),
    .OFFSET(3)
) u_trip_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .cause(trip)
);

bind sdf_ctrl_regs sdf_refusal_cover #(
    .REASONS(9)
) u_refusal_cover (
    .clk(clk),
    .rst_n(rst_n),
    .reason({
      apb_rsp.ready && apb_rsp.error && decode_q.target == TARGET_CAPTURE,
      apb_rsp.ready && apb_rsp.error && decode_q.target == TARGET_COEF,
      apb_rsp.ready && apb_rsp.error && decode_q.target == TARGET_ENGINE,
      apb_rsp.ready && apb_rsp.error && decode_q.target == TARGET_LUT,
      apb_rsp.ready && apb_rsp.error && decode_q.target == TARGET_PULSE,
      apb_rsp.ready && apb_rsp.error && decode_q.target inside {TARGET_BRANCH, TARGET_CARRIER},
      apb_rsp.ready && apb_rsp.error && decode_q.target == TARGET_GLOBAL,
      state == EXEC && decode_q.target == TARGET_ERROR,
      state == IDLE && apb_req.valid && !apb_req.addr[17] && apb_req.prot[1:0] != HOST_PROT
    })
);

bind sdf_ctrl_branch sdf_refusal_cover #(
    .REASONS(5),
    .OFFSET (9)
) u_refusal_cover (
    .clk(clk),
    .rst_n(rst_n),
    .reason({
      access && command_error && written[CMD_ROLLBACK] && !stat.rollback_valid,
      access && command_error && written[CMD_SWAP] && engine_own,
      access && command_error && written[CMD_SWAP] && stat.swap_busy,
      access && command_error && written[CMD_SWAP] && written[CMD_ROLLBACK],
      access && !mapped
    })
);

bind sdf_ctrl_engine sdf_refusal_cover #(
    .REASONS(5),
    .OFFSET (14)
) u_refusal_cover (
    .clk(clk),
    .rst_n(rst_n),
    .reason({
      build_write && selected_swap_busy,
      build_write && selected_readback.build_busy,
      build_write && !selected_coef.coef_valid,
      build_write && selected_owned,
      access && !mapped
    })
);

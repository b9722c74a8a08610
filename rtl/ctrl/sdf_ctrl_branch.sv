// Branch registers

module sdf_ctrl_branch (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    access,
    input  logic                                                    write,
    input  logic                                                    carrier_access,
    input  logic                      [sdf_ctrl_pkg::CARRIER_W-1:0] carrier,
    input  sdf_ctrl_pkg::block_word_t                               word,
    input  logic                      [        sdf_pkg::DATA_W-1:0] wdata,
    input  logic                                                    pulse_write,
    input  logic                      [   sdf_ctrl_pkg::STRB_W-1:0] strb,
    output logic                      [        sdf_pkg::DATA_W-1:0] rdata,
    output logic                                                    error,
    output sdf_pkg::branch_cfg_t                                    cfg,
    output sdf_pkg::branch_cmd_t                                    cmd,
    input  logic                      [  sdf_pkg::NUM_CARRIERS-1:0] nco_sync,
    input  sdf_pkg::branch_evt_t                                    evt,
    input  sdf_pkg::eng_branch_evt_t                                eng_evt,
    input  sdf_pkg::branch_stat_t                                   stat,
    input  logic                                                    engine_own,
    output logic                                                    irq
);

  import sdf_pkg::*;
  import sdf_ctrl_pkg::*;

  localparam int unsigned GROUP_WORD_W = BLOCK_WORD_W - 3;
  localparam int unsigned STAGE_W = $clog2(NUM_CFR_STAGES);
  localparam int unsigned TERM_W = $clog2(DPD_TERMS);

  logic [DATA_W-1:0] read_word;
  logic [DATA_W-1:0] strobe_mask;
  logic [DATA_W-1:0] written;
  logic [DATA_W-1:0] kept;
  logic mapped;
  carrier_cfg_t carrier_next;
  logic command_error;
  logic host_write;
  logic carrier_write;
  logic [$clog2(NUM_COUNTERS)-1:0] count_index;
  logic count_mapped;
  logic [STAGE_W-1:0] stage;
  logic [TERM_W-1:0] term;
  logic [CARRIER_W-1:0] spill_source;
  logic [CARRIER_W-1:0] spill_target;
  logic cfr_on;
  logic spill_change;
  logic [NUM_CARRIERS-1:0] stale_clear;
  evt_vector_t flag;
  evt_vector_t flag_clear;
  evt_vector_t enable;
  logic [NUM_COUNTERS-1:0] count_clear;
  count_t [NUM_COUNTERS-1:0] count;

  assign stage = word[2+:STAGE_W];
  assign term = word[0+:TERM_W];
  assign spill_source = word[CARRIER_W+:CARRIER_W];
  assign spill_target = word[0+:CARRIER_W];

  // Find the counter behind a counter word
  always_comb begin
    count_index  = '0;
    count_mapped = 1'b0;
    unique case (word[BLOCK_WORD_W-1:3])
      BR_CNT[BLOCK_WORD_W-1:3]: begin
        count_index  = $bits(count_index)'(CNT_UNDERFLOW) + $bits(count_index)'(word[2:0]);
        count_mapped = word[2:0] <= 3'(CNT_DPD_SAT);
      end
      BR_CNT_PEAK_DROP[BLOCK_WORD_W-1:3]: begin
        count_index  = $bits(count_index)'(CNT_PEAK_DROP) + $bits(count_index)'(word[1:0]);
        count_mapped = !word[2];
      end
      BR_CNT_BUDGET_REFUSAL[BLOCK_WORD_W-1:3]: begin
        count_index  = $bits(count_index)'(CNT_BUDGET_REFUSAL) + $bits(count_index)'(word[2:0]);
        count_mapped = 1'b1;
      end
      default: ;
    endcase
  end

  // Read every register of the branch
  always_comb begin
    read_word = '0;
    mapped = 1'b0;
    if (carrier_access) begin
      mapped = 1'b1;
      unique case (car_reg_e'(word[CAR_REG_W-1:0]))
        CAR_CTRL: read_word[0] = cfg.carrier[carrier].enable;
        CAR_GAIN: read_word[15:0] = cfg.carrier[carrier].gain;
        CAR_FREQ: read_word = cfg.carrier[carrier].freq;
        CAR_EVM_BUDGET: read_word[15:0] = cfg.carrier[carrier].evm_budget;
        CAR_CFR_WEIGHT: read_word[15:0] = cfg.carrier[carrier].cfr_weight;
        CAR_PULSE_ENERGY: read_word[15:0] = cfg.carrier[carrier].pulse_energy;
        CAR_METER_WINDOW: read_word[3:0] = cfg.carrier[carrier].meter_window;
        CAR_POWER: read_word = stat.carrier_power[carrier];
        default: mapped = 1'b0;
      endcase
    end else if (count_mapped) begin
      mapped = 1'b1;
      read_word[COUNT_W-1:0] = count[count_index];
    end else begin
      unique case (word[BLOCK_WORD_W-1:3])
        GROUP_WORD_W'(0): begin
          mapped = word[2:0] != 3'd7;
          unique case (word)
            BR_CTRL: read_word[0] = cfg.soft_reset;
            BR_STATUS: begin
              read_word[0] = stat.swap_busy;
              read_word[1] = stat.active_bank;
              read_word[2] = stat.bypass;
              read_word[3] = stat.rollback_valid;
              read_word[4] = stat.rollback_bypass;
              read_word[5] = stat.tripped;
              read_word[6+:NUM_GROUPS] = stat.group_tripped;
              read_word[8] = engine_own;
              read_word[9] = stat.gain_unity;
            end
            BR_GROUP: begin
              for (int unsigned index = 0; index < NUM_CARRIERS; index++) begin
                read_word[index] = cfg.carrier[index].group;
              end
            end
            BR_EVT_FLAG: read_word[EVT_W-1:0] = flag;
            BR_EVT_ENABLE: read_word[EVT_W-1:0] = enable;
            BR_EVT_PENDING: read_word[EVT_W-1:0] = flag & enable;
            default: ;
          endcase
        end
        BR_CFR[BLOCK_WORD_W-1:3]: begin
          mapped = 1'b1;
          unique case (word[1:0])
            2'(CFR_THRESHOLD): read_word[15:0] = cfg.cfr[stage].threshold;
            2'(CFR_PULSE): begin
              read_word[4:0]  = cfg.cfr[stage].pulse_len;
              read_word[12:8] = cfg.cfr[stage].leak_shift;
            end
            2'(CFR_SHARE): read_word[15:0] = cfg.cfr[stage].budget_share;
            2'(CFR_GUARANTEE): begin
              read_word[3:0] = cfg.cfr[stage].guaranteed[0];
              read_word[7:4] = cfg.cfr[stage].guaranteed[1];
            end
            default: ;
          endcase
        end
        BR_DPD_LAG[BLOCK_WORD_W-1:3], BR_DPD_LAG[BLOCK_WORD_W-1:3] + 1'b1: begin
          mapped = word[3:0] < 4'(DPD_TERMS);
          if (mapped) begin
            read_word[1:0] = cfg.dpd_term[term].mem_lag;
            read_word[5:4] = cfg.dpd_term[term].env_lag;
          end
        end
        BR_PROT_WINDOW[BLOCK_WORD_W-1:3]: begin
          mapped = word[2:0] != 3'd7;
          unique case (word)
            BR_PROT_WINDOW: read_word[4:0] = cfg.protect.window_log2;
            BR_PROT_MEAN_LIMIT: read_word = cfg.protect.mean_limit;
            BR_PROT_PEAK_LIMIT: read_word = cfg.protect.peak_limit;
            BR_PROT_RAMP: read_word[15:0] = cfg.protect.ramp_len;
            BR_GLIM_WINDOW: read_word[4:0] = cfg.group_limit.window_log2;
            BR_GLIM_LIMIT: read_word = cfg.group_limit.limit[0];
            BR_GLIM_LIMIT + 1'b1: read_word = cfg.group_limit.limit[1];
            default: ;
          endcase
        end
        BR_MEAN_POWER[BLOCK_WORD_W-1:3]: begin
          mapped = 1'b1;
          unique case (word)
            BR_MEAN_POWER: read_word = stat.mean_power;
            BR_PEAK_POWER: read_word = stat.peak_power;
            BR_GROUP_POWER: read_word = stat.group_power[0];
            BR_GROUP_POWER + 1'b1: read_word = stat.group_power[1];
            BR_CARRIER_POWER, BR_CARRIER_POWER + block_word_t'(1), BR_CARRIER_POWER + block_word_t'(2),
            BR_CARRIER_POWER + block_word_t'(3):
            read_word = stat.carrier_power[word[CARRIER_W-1:0]];
            default: ;
          endcase
        end
        BR_NCO_PHASE[BLOCK_WORD_W-1:3]: begin
          mapped = word[CARRIER_W];
          read_word = cfg.nco_phase[word[CARRIER_W-1:0]];
        end
        BR_CFR_SPILL[BLOCK_WORD_W-1:3], BR_CFR_SPILL[BLOCK_WORD_W-1:3] + 1'b1: begin
          mapped = 1'b1;
          read_word = cfg.cfr_spill[spill_source][spill_target];
        end
        BR_CFR_STALE[BLOCK_WORD_W-1:3]: begin
          mapped = word == BR_CFR_STALE;
          read_word[NUM_CARRIERS-1:0] = cfg.cfr_spill_stale;
        end
        default: ;
      endcase
    end
  end

  // Apply byte strobes
  always_comb begin
    for (int unsigned index = 0; index < STRB_W; index++) begin
      strobe_mask[8*index+:8] = {8{strb[index]}};
    end
  end

  assign written = wdata & strobe_mask;
  assign kept = ~strobe_mask;
  assign host_write = access && write && mapped && !carrier_access && !command_error;
  assign carrier_write = access && write && carrier_access;

  // Refuse conflicting swap and rollback commands
  // A rollback without a valid rollback state is refused here because the bank ignores it
  // and never raises swap_done. A swap or rollback while the engine owns the branch would
  // flip the bank that the engine is still filling.
  assign command_error = write && !carrier_access && word == BR_CMD &&
      ((written[CMD_SWAP] && written[CMD_ROLLBACK]) ||
       ((written[CMD_SWAP] || written[CMD_ROLLBACK]) && (stat.swap_busy || engine_own)) ||
       (written[CMD_ROLLBACK] && !stat.rollback_valid));

  // Update the addressed carrier
  always_comb begin
    carrier_next = cfg.carrier[carrier];
    unique case (car_reg_e'(word[CAR_REG_W-1:0]))
      CAR_CTRL: carrier_next.enable = (carrier_next.enable & kept[0]) | written[0];
      CAR_GAIN: carrier_next.gain = (carrier_next.gain & kept[15:0]) | written[15:0];
      CAR_FREQ: carrier_next.freq = (carrier_next.freq & kept) | written;
      CAR_EVM_BUDGET:
      carrier_next.evm_budget = (carrier_next.evm_budget & kept[15:0]) | written[15:0];
      CAR_CFR_WEIGHT:
      carrier_next.cfr_weight = (carrier_next.cfr_weight & kept[15:0]) | written[15:0];
      CAR_PULSE_ENERGY:
      carrier_next.pulse_energy = (carrier_next.pulse_energy & kept[15:0]) | written[15:0];
      CAR_METER_WINDOW:
      carrier_next.meter_window = (carrier_next.meter_window & kept[3:0]) | written[3:0];
      default: ;
    endcase
  end

  // Write configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= cfg_reset();
      enable <= '0;
    end else begin
      cfg.cfr_spill_stale <= (cfg.cfr_spill_stale & ~stale_clear)
                           | (spill_change ? NUM_CARRIERS'(1) << carrier : '0);
      if (carrier_write) begin
        cfg.carrier[carrier] <= carrier_next;
      end else if (host_write) begin
        unique case (word[BLOCK_WORD_W-1:3])
          GROUP_WORD_W'(0): begin
            unique case (word)
              BR_CTRL: cfg.soft_reset <= (cfg.soft_reset & kept[0]) | written[0];
              BR_GROUP: begin
                for (int unsigned index = 0; index < NUM_CARRIERS; index++) begin
                  cfg.carrier[index].group <= (cfg.carrier[index].group & kept[index]) | written[index];
                end
              end
              BR_EVT_ENABLE:
              enable <= ((enable & kept[EVT_W-1:0]) | written[EVT_W-1:0]) & EVT_DEFINED;
              default: ;
            endcase
          end
          BR_CFR[BLOCK_WORD_W-1:3]: begin
            unique case (word[1:0])
              2'(CFR_THRESHOLD):
              cfg.cfr[stage].threshold <= (cfg.cfr[stage].threshold & kept[15:0]) | written[15:0];
              2'(CFR_PULSE): begin
                cfg.cfr[stage].pulse_len <= (cfg.cfr[stage].pulse_len & kept[4:0]) | written[4:0];
                cfg.cfr[stage].leak_shift <= (cfg.cfr[stage].leak_shift & kept[12:8]) | written[12:8];
              end
              2'(CFR_SHARE):
              cfg.cfr[stage].budget_share <= (cfg.cfr[stage].budget_share & kept[15:0]) | written[15:0];
              2'(CFR_GUARANTEE): begin
                cfg.cfr[stage].guaranteed[0] <= (cfg.cfr[stage].guaranteed[0] & kept[3:0]) | written[3:0];
                cfg.cfr[stage].guaranteed[1] <= (cfg.cfr[stage].guaranteed[1] & kept[7:4]) | written[7:4];
              end
              default: ;
            endcase
          end
          BR_DPD_LAG[BLOCK_WORD_W-1:3], BR_DPD_LAG[BLOCK_WORD_W-1:3] + 1'b1: begin
            cfg.dpd_term[term].mem_lag <= (cfg.dpd_term[term].mem_lag & kept[1:0]) | written[1:0];
            cfg.dpd_term[term].env_lag <= (cfg.dpd_term[term].env_lag & kept[5:4]) | written[5:4];
          end
          BR_PROT_WINDOW[BLOCK_WORD_W-1:3]: begin
            unique case (word)
              BR_PROT_WINDOW:
              cfg.protect.window_log2 <= (cfg.protect.window_log2 & kept[4:0]) | written[4:0];
              BR_PROT_MEAN_LIMIT:
              cfg.protect.mean_limit <= (cfg.protect.mean_limit & kept) | written;
              BR_PROT_PEAK_LIMIT:
              cfg.protect.peak_limit <= (cfg.protect.peak_limit & kept) | written;
              BR_PROT_RAMP:
              cfg.protect.ramp_len <= (cfg.protect.ramp_len & kept[15:0]) | written[15:0];
              BR_GLIM_WINDOW:
              cfg.group_limit.window_log2 <= (cfg.group_limit.window_log2 & kept[4:0]) | written[4:0];
              BR_GLIM_LIMIT:
              cfg.group_limit.limit[0] <= (cfg.group_limit.limit[0] & kept) | written;
              BR_GLIM_LIMIT + 1'b1:
              cfg.group_limit.limit[1] <= (cfg.group_limit.limit[1] & kept) | written;
              default: ;
            endcase
          end
          BR_NCO_PHASE[BLOCK_WORD_W-1:3]: begin
            cfg.nco_phase[word[CARRIER_W-1:0]] <= (cfg.nco_phase[word[CARRIER_W-1:0]] & kept) | written;
          end

          // The diagonal of the spill table is never stored, so it reads zero
          BR_CFR_SPILL[BLOCK_WORD_W-1:3], BR_CFR_SPILL[BLOCK_WORD_W-1:3] + 1'b1: begin
            if (spill_source != spill_target) begin
              cfg.cfr_spill[spill_source][spill_target] <=
                spill_entry_t'((cfg.cfr_spill[spill_source][spill_target] & kept) | written);
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Mark a carrier's spill stale when its operator changes its frequency or pulse with a detector
  // on, and clear the marks that the host writes ones to
  assign cfr_on = (cfg.cfr[0].threshold != '0 && cfg.cfr[0].threshold != '1)
               || (cfg.cfr[1].threshold != '0 && cfg.cfr[1].threshold != '1);
  assign spill_change = cfr_on && ((carrier_write && (car_reg_e'(word[CAR_REG_W-1:0]) == CAR_FREQ
                                   || car_reg_e'(word[CAR_REG_W-1:0]) == CAR_PULSE_ENERGY))
                                   || pulse_write);
  assign stale_clear = host_write && word == BR_CFR_STALE ? written[NUM_CARRIERS-1:0] : '0;

  // Clear flags and counters
  always_comb begin
    flag_clear  = '0;
    count_clear = '0;
    if (host_write && word == BR_EVT_FLAG) begin
      flag_clear = written[EVT_W-1:0];
    end
    if (host_write && count_mapped && strb != '0) begin
      count_clear[count_index] = 1'b1;
    end
  end

  // Issue commands for one clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd <= '0;
    end else begin
      cmd <= '0;
      cmd.nco_sync <= nco_sync;
      if (host_write && word == BR_CMD) begin
        cmd.swap <= written[CMD_SWAP];
        cmd.rollback <= written[CMD_ROLLBACK];
        cmd.trip_clear <= written[CMD_TRIP_CLEAR];
        cmd.group_trip_clear <= written[CMD_GROUP_TRIP_CLEAR+:NUM_GROUPS];
      end
    end
  end

  // Answer the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata <= '0;
      error <= 1'b0;
    end else if (access) begin
      rdata <= write ? '0 : read_word;
      error <= !mapped || command_error;
    end
  end

  // Sticky flags, counters and interrupt
  sdf_ctrl_events u_events (
      .clk        (clk),
      .rst_n      (rst_n),
      .evt        (evt),
      .eng_evt    (eng_evt),
      .flag_clear (flag_clear),
      .enable     (enable),
      .count_clear(count_clear),
      .flag       (flag),
      .count      (count),
      .irq        (irq)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd.swap && cmd.rollback))
  else $error("sdf_ctrl_branch: swap and rollback together");
  assert property (@(posedge clk) disable iff (!rst_n) (cmd.swap || cmd.rollback) |-> !$past(
      stat.swap_busy
  ))
  else $error("sdf_ctrl_branch: swap issued while busy");
  assert property (@(posedge clk) disable iff (!rst_n) cmd.rollback |-> $past(stat.rollback_valid))
  else $error("sdf_ctrl_branch: rollback issued without a rollback copy");
  assert property (@(posedge clk) disable iff (!rst_n) cmd != '0 |=> cmd == '0)
  else $error("sdf_ctrl_branch: command longer than one clock");
  assert property (@(posedge clk) disable iff (!rst_n) (cmd.swap || cmd.rollback) |-> !$past(
      engine_own
  ))
  else $error("sdf_ctrl_branch: swap issued while the engine owns the branch");

  // Refused accesses change nothing
  assert property (@(posedge clk) disable iff (!rst_n) access && (!mapped || command_error) |->
      flag_clear == '0 && count_clear == '0)
  else $error("sdf_ctrl_branch: refused access cleared a flag or counter");
  assert property (@(posedge clk) disable iff (!rst_n) access && (!mapped || command_error) |=>
      cmd == '0 && $stable(
      cfg
  ) && $stable(
      enable
  ))
  else $error("sdf_ctrl_branch: refused access wrote a register or issued a command");
`endif

endmodule

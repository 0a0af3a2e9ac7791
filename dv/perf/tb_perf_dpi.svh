// Calls for the C++ sequencer

export "DPI-C" function tb_perf_const;
export "DPI-C" function tb_perf_buckets;
export "DPI-C" function tb_perf_errors;
export "DPI-C" function tb_perf_probe_reset;
export "DPI-C" function tb_perf_probe_enable;
export "DPI-C" function tb_perf_probe_report;

// Give the sequencer the register map, so it is kept in one place. An
// unknown name returns -1.
function automatic int tb_perf_const(string name);
  case (name)
    "MOVE_LOG_LINES": return SCH_REG_MOVE_LOG_LINES;
    "MOVE_LOG_BASE_LO": return int'(SCH_REG_MOVE_LOG_BASE_LO);
    "MOVE_LOG_BASE_HI": return int'(SCH_REG_MOVE_LOG_BASE_HI);
    "TDESC_BASE": return int'(SCH_REG_TDESC_BASE);
    "TDESC_STRIDE": return int'(SCH_REG_TDESC_STRIDE);
    "TDESC_BASE_LO": return int'(SCH_REG_TDESC_BASE_LO);
    "TDESC_BASE_HI": return int'(SCH_REG_TDESC_BASE_HI);
    "TDESC_STASH_LO": return int'(SCH_REG_TDESC_STASH_LO);
    "TDESC_STASH_HI": return int'(SCH_REG_TDESC_STASH_HI);
    "TDESC_CFG": return int'(SCH_REG_TDESC_CFG);
    "TDESC_SEED1": return int'(SCH_REG_TDESC_SEED1);
    "TDESC_SEED2": return int'(SCH_REG_TDESC_SEED2);
    "TCFG_KICK_LSB": return SCH_REG_TCFG_KICK_LSB;
    "TCFG_RETRY_LSB": return SCH_REG_TCFG_RETRY_LSB;
    "TCFG_BUDGET_LSB": return SCH_REG_TCFG_BUDGET_LSB;
    "TCTL_BASE": return int'(SCH_REG_TCTL_BASE);
    "TCTL_STRIDE": return int'(SCH_REG_TCTL_STRIDE);
    "TCTL_CTRL": return int'(SCH_REG_TCTL_CTRL);
    "TCTL_STATUS": return int'(SCH_REG_TCTL_STATUS);
    "TSTATUS_READY": return SCH_REG_TSTATUS_READY;
    "QUEUE_BASE": return int'(SCH_REG_QUEUE_BASE);
    "QUEUE_STRIDE": return int'(SCH_REG_QUEUE_STRIDE);
    "Q_SQ_BASE_LO": return int'(SCH_REG_Q_SQ_BASE_LO);
    "Q_SQ_BASE_HI": return int'(SCH_REG_Q_SQ_BASE_HI);
    "Q_CQ_BASE_LO": return int'(SCH_REG_Q_CQ_BASE_LO);
    "Q_CQ_BASE_HI": return int'(SCH_REG_Q_CQ_BASE_HI);
    "Q_SIZE": return int'(SCH_REG_Q_SIZE);
    "Q_CTRL": return int'(SCH_REG_Q_CTRL);
    "Q_COAL": return int'(SCH_REG_Q_COAL);
    "Q_SQ_TAIL": return int'(SCH_REG_Q_SQ_TAIL);
    "Q_CQ_HEAD": return int'(SCH_REG_Q_CQ_HEAD);
    "STAT_BASE": return int'(SCH_REG_STAT_BASE);
    "STAT_STRIDE": return int'(SCH_REG_STAT_STRIDE);
    "STAT_INSERTS": return int'(SCH_REG_STAT_INSERTS);
    "STAT_STASH_INSERTS": return int'(SCH_REG_STAT_STASH_INSERTS);
    "STAT_RETRIES": return int'(SCH_REG_STAT_RETRIES);
    "STAT_KICKS0": return int'(SCH_REG_STAT_KICKS0);
    default: return -1;
  endcase
endfunction

// Both buckets of an inline key, after the hash rules
function automatic void tb_perf_buckets(longint unsigned key, int log2_buckets, int seed1,
                                        int seed2, output int primary, output int alternate);
  key_hash_t hash;
  hash = hash_key(1'b0, log2_buckets, seed1, seed2, {448'd0, key}, 8);
  primary = int'(hash.primary);
  alternate = int'(hash.alternate);
endfunction

// Check failures of the memory model
function automatic int tb_perf_errors();
  return u_mem.error_count;
endfunction

function automatic void tb_perf_probe_reset();
  probe_reset();
endfunction

function automatic void tb_perf_probe_enable(bit on);
  probe_on = on;
endfunction

function automatic void tb_perf_probe_report(longint completions);
  probe_report(completions);
endfunction

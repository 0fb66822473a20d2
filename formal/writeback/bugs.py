# Deliberate test bugs of the writeback proof

# Id, property meant to fail, proof folder, proof task, bounded task, file, whole line before,
# line after
MUTANTS = [
    ("FW1", "DropEntryFree", "writeback", "prove", "bugs_bmc", "rtl/wb/ksc_writeback.sv",
     "credit_q[k].drop     <= (pool_drain[k] && pick_drop[k]) || (side_drain[k] && side_drop[k]);",
     "credit_q[k].drop     <= pool_drop[k].valid;"),
    ("FW2", "DropCreditPerDrop", "writeback", "prove", "bugs_bmc", "rtl/wb/ksc_writeback.sv",
     "credit_q[k].drop     <= (pool_drain[k] && pick_drop[k]) || (side_drain[k] && side_drop[k]);",
     "credit_q[k].drop     <= (pool_drain[k] && pick_reclaim[k]) || "
     "(side_drain[k] && side_drop[k]);"),
    ("FW3", "DropWritesNoBank", "writeback", "prove", "bugs_bmc", "rtl/wb/ksc_wb_pool.sv",
     "entry_q[drop_idx].meta <= drop_i.meta;",
     "entry_q[drop_idx].meta <= drop_i.meta; entry_q[drop_idx].meta.trap <= TRAP_NONE;"),
]

# Name the proof's plain assertions by the signal they check
PROPS_NAMES = [
    ("retire_ok", "RetireOnlyPending"),
    ("lost_ok", "NoneLostWhenIdle"),
    ("killed_ok", "KilledWhenFlushed"),
    ("fault_ok", "FaultOnlyWhenArrived"),
    ("fault_kept_ok", "FaultKeptOverKill"),
    ("credit_ok", "CreditWithRetire"),
    ("drop_credit_ok", "DropCreditPerDrop"),
    ("release_ok", "ReleaseWithRetire"),
    ("pred_ok", "PredWriteWithCleanRetire"),
    ("write_ok", "ResultWriteInRegion"),
    ("result_writes", "ResultWriteInRegion"),
]
WRAPPER_NAMES = [
    ("drop_free_ok", "DropEntryFree"),
    ("drop_no_bank_ok", "DropWritesNoBank"),
    ("pending_ok", "PendingInPools"),
    ("places_ok", "LoadPlacesCounted"),
    ("credits_ok", "CreditsMatchEntries"),
    ("entries_ok", "EntriesConsistent"),
    ("rows_ok", "HeldRowsInRegion"),
]
SOURCES = {
    "ksc_writeback_flow_props.sv": ("writeback", PROPS_NAMES),
    "ksc_writeback_flow_formal.sv": ("writeback", WRAPPER_NAMES),
}

SIM_TARGET = "formal-sim-wb"
SIM_SCOPE = r"u_flow_props"

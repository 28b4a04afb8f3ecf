# =============================================================================
# keep_tmr.tcl : keep register copies that share a next state
# =============================================================================

# =============================================================================
# Triplicated registers
# =============================================================================

# The copies of nsk_tmr_reg share one next-state function, so opt_merge would
# fold them into one flop. A keep attribute on each copy stops that.
select -set tmr_copies {nsk_tmr_reg*/t:$*dff*}
setattr -set keep 1 @tmr_copies
tee -o $::env(REPORTS_DIR)/tmr_keep.txt select -count @tmr_copies
select -clear

# =============================================================================
# Frame phase copies
# =============================================================================

# The master phase register of nsk_time and its per-lane copies would merge in
# the same way and put every transmit lane back on one net.
select -set phase_copies {nsk_time*/w:phase_q} {nsk_time*/w:*phase_copy_q} %u {%ci1:+[Q]} {nsk_time*/t:$*dff*} %i
setattr -set keep 1 @phase_copies
tee -o $::env(REPORTS_DIR)/phase_keep.txt select -count @phase_copies
select -clear

# =============================================================================
# Reset tree
# =============================================================================

# The branch, leaf and output enable registers of nsk_reset_reg share their
# inputs level by level and would merge back into one net per level.
select -set reset_copies {nsk_reset_reg*/t:$*dff*}
setattr -set keep 1 @reset_copies
tee -o $::env(REPORTS_DIR)/reset_keep.txt select -count @reset_copies
select -clear

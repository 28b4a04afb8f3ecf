# =============================================================================
# keep_tmr.tcl : keep the three copies of triplicated registers
# =============================================================================

# The copies of nsk_tmr_reg share one next-state function, so opt_merge would
# fold them into one flop. A keep attribute on each copy stops that.
select -set tmr_copies {nsk_tmr_reg*/t:$*dff*}
setattr -set keep 1 @tmr_copies
tee -o $::env(REPORTS_DIR)/tmr_keep.txt select -count @tmr_copies
select -clear

# ============================================================================
# m55_copy.ys : One flattened copy of aw_qk for the m55 proof
# ============================================================================
# row_score is cut to an input, shared by both copies, so the multiplier
# array drops out. Registers without reset start at zero in both copies.

hierarchy -top m55_seen
proc
flatten
expose -input w:u_qk.row_score
memory
opt_clean -purge
setundef -zero -init
async2sync

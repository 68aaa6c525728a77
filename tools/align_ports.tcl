# ============================================================================
# align_ports.tcl : Router hook that aligns the virtual port clock
# ============================================================================

# Kept in the database, so every later step and report follows the tree
align_virtual_clocks -follow

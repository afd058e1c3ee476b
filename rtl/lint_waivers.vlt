`verilator_config

// Lint waivers, each with its reason above it

// Package constants serve every build, and each build uses only some
lint_off -rule UNUSEDPARAM -file "*/cq_pkg.sv"

// The store applies the closed-bank unread status to its own swaps, and no other unit reads it
lint_off -rule UNUSEDSIGNAL -file "*/cq_dba_top.sv" -match "*obs_closed_unread*"

// Reserved record bits are zero by definition and are not stored
lint_off -rule UNUSEDSIGNAL -file "*/cq_list_buf.sv" -match "*i_wr_data*"

// GPON alloc-IDs are 12 bits, so the table's upper two alloc-ID bits are ignored there
lint_off -rule UNUSEDSIGNAL -file "*/cq_dba_top.sv" -match "*map_alloc_id*"

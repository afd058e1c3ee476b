`verilator_config

// Lint waivers, each with its reason above it

// Package constants serve every build, and each build uses only some
lint_off -rule UNUSEDPARAM -file "*/cq_pkg.sv"

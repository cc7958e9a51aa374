`verilator_config

// the packages are the shared definitions of every build, and a build need not use each constant
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

`verilator_config

// testbench wrappers and the cover-point checkers are not RTL. Their cover properties still count,
// because coverage_off leaves user points in place.
coverage_off -file "*/dv/jtp/tb/*"
coverage_off -file "*/dv/coverage/*"

// size functions of a build, called by no logic
coverage_off -file "*/rtl/jtp/sch_jtp_pkg.sv" -lines 68-82  // function automatic int unsigned jtp_pairs(sch_jtp_cfg_t cfg);

// the build state takes only the five values of build_state_e
coverage_off -file "*/rtl/jtp/sch_jtp_readout.sv" -lines 193  // default: state <= BuildIdle;

// a bank word that has no item is unmapped, so its write ends in PSLVERR and never reaches the bank
coverage_off -file "*/rtl/jtp/sch_jtp_regs.sv" -lines 541  // default: ;
coverage_off -file "*/rtl/jtp/sch_jtp_regs.sv" -lines 549  // default: ;

`verilator_config

// testbench wrappers and the cover-point checkers are not RTL. Their cover properties still count,
// because coverage_off leaves user points in place.
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/coverage/*"

// size functions of the build parameters, evaluated only during elaboration
coverage_off -file "*/rtl/sch_pkg.sv" -lines 79-101  // function automatic int unsigned sch_samples_w(sch_cfg_t cfg);

// the APB state takes only the three values of apb_state_e
coverage_off -file "*/rtl/sch_regs.sv" -lines 530  // default: state <= ApbIdle;

// a link word is written only when it is writable, and every writable word has its own item
coverage_off -file "*/rtl/sch_regs.sv" -lines 645  // default: ;

// the pending state takes only the three values of pend_state_e
coverage_off -file "*/rtl/sch_feeder.sv" -lines 106  // default: pend_state_q <= PendEmpty;

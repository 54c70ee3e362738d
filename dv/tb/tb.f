dv/tb/amq_plant_pkg.sv
dv/tb/amq_dut_if.sv
dv/tb/amq_apb_if.sv
dv/tb/amq_env_pkg.sv
dv/model/amq_model_pkg.sv
dv/model/amq_reg_model_pkg.sv
dv/tb/amq_scoreboard_pkg.sv
dv/tb/amq_tone_lock_pkg.sv
dv/checkers/amq_fe_checker.sv
dv/checkers/amq_ffe_checker.sv
dv/checkers/amq_dfe_checker.sv
dv/checkers/amq_tr_checker.sv
dv/checkers/amq_seq_checker.sv
dv/checkers/amq_regs_checker.sv
dv/checkers/amq_rfi_checker.sv
dv/checkers/amq_acq_checker.sv
dv/checkers/amq_eq_checker.sv
dv/checkers/amq_loss_checker.sv
dv/checkers/amq_cover.sv
dv/tests/amq_test_lib_pkg.sv
dv/tests/amq_tests_startup_pkg.sv
dv/tests/amq_tests_loops_pkg.sv
dv/tests/amq_tests_tone_pkg.sv
dv/tests/amq_tests_tone_corner_pkg.sv
dv/tests/amq_tests_tone_track_pkg.sv
dv/tests/amq_tests_power_pkg.sv
dv/tests/amq_tests_mutant_pkg.sv
dv/tests/amq_tests_pkg.sv
dv/tests/amq_startup_probes.sv
dv/tests/amq_tone_probes.sv
dv/tests/amq_power_probes.sv
dv/tests/amq_mutant_probes.sv
dv/tests/amq_blw_probes.sv
dv/tb/amq_harness.sv
dv/tb/tb_top.sv

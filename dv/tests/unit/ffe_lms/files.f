rtl/amq_pkg.sv
rtl/amq_preset_pkg.sv
rtl/amq_sample_if.sv
rtl/amq_eq_if.sv
rtl/amq_dec_if.sv
rtl/amq_ctrl_if.sv
rtl/amq_reg_if.sv
rtl/amq_ffe_coef.sv
rtl/amq_ffe_history.sv
rtl/amq_ffe_lms.sv
rtl/amq_ffe.sv
dv/checkers/amq_ffe_checker.sv
dv/tests/unit/ffe_lms/tb_ffe_lms.sv

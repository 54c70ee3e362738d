[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc boolector

[script]
read_slang --no-implicit-memories --top amq_ffe_formal amq_pkg.sv amq_preset_pkg.sv amq_sample_if.sv amq_eq_if.sv amq_dec_if.sv amq_ctrl_if.sv amq_reg_if.sv amq_ffe_coef.sv amq_ffe_history.sv amq_ffe_lms.sv amq_ffe.sv amq_ffe_formal.sv
prep -top amq_ffe_formal
cutpoint w:u_ffe.u_coef.acc
opt_clean

[files]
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
dv/formal/amq_ffe_formal.sv

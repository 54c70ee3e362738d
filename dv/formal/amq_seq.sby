[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --top amq_seq_formal amq_pkg.sv amq_dec_if.sv amq_ctrl_if.sv amq_reg_if.sv amq_seq_activity.sv amq_seq_prune.sv amq_seq.sv amq_seq_formal.sv
prep -top amq_seq_formal

[files]
rtl/amq_pkg.sv
rtl/amq_dec_if.sv
rtl/amq_ctrl_if.sv
rtl/amq_reg_if.sv
rtl/amq_seq_activity.sv
rtl/amq_seq_prune.sv
rtl/amq_seq.sv
dv/formal/amq_seq_formal.sv

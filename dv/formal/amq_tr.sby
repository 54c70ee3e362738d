[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --top amq_tr_formal amq_pkg.sv amq_preset_pkg.sv amq_sample_if.sv amq_dec_if.sv amq_ctrl_if.sv amq_reg_if.sv amq_tr_detector.sv amq_tr_loop.sv amq_tr_limiter.sv amq_tr.sv amq_tr_formal.sv
cover: read_slang -D AMQ_COVER --top amq_tr_formal amq_pkg.sv amq_preset_pkg.sv amq_sample_if.sv amq_dec_if.sv amq_ctrl_if.sv amq_reg_if.sv amq_tr_detector.sv amq_tr_loop.sv amq_tr_limiter.sv amq_tr.sv amq_tr_formal.sv
prep -top amq_tr_formal

[files]
rtl/amq_pkg.sv
rtl/amq_preset_pkg.sv
rtl/amq_sample_if.sv
rtl/amq_dec_if.sv
rtl/amq_ctrl_if.sv
rtl/amq_reg_if.sv
rtl/amq_tr_detector.sv
rtl/amq_tr_loop.sv
rtl/amq_tr_limiter.sv
rtl/amq_tr.sv
dv/formal/amq_tr_formal.sv

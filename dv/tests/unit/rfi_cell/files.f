rtl/amq_pkg.sv
rtl/amq_rfi_sine.sv
rtl/amq_rfi_nco.sv
rtl/amq_rfi_weight.sv
rtl/amq_rfi_lock.sv
rtl/amq_rfi_cell.sv
dv/checkers/amq_rfi_checker.sv
dv/tests/unit/rfi_cell/rfi_cell_model_pkg.sv
dv/tests/unit/rfi_cell/tb_rfi_cell.sv

[gold]
read_slang --top amq_acq_lane rtl/amq_pkg.sv rtl/amq_acq_lane.sv
prep -top amq_acq_lane

[gate]
read_slang --top amq_acq_lane rtl/amq_pkg.sv build/mutants/check/M04/rtl/amq_acq_lane.sv
prep -top amq_acq_lane

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla

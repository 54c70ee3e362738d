# M35 equivalence

[gold]
read_slang --top amq_rfi_cell rtl/amq_pkg.sv rtl/amq_rfi_sine.sv rtl/amq_rfi_nco.sv rtl/amq_rfi_weight.sv rtl/amq_rfi_lock.sv rtl/amq_rfi_cell.sv
prep -top amq_rfi_cell

[gate]
read_slang --top amq_rfi_cell rtl/amq_pkg.sv rtl/amq_rfi_sine.sv rtl/amq_rfi_nco.sv rtl/amq_rfi_weight.sv rtl/amq_rfi_lock.sv build/mutants/check/M35/rtl/amq_rfi_cell.sv
prep -top amq_rfi_cell

# Keep the detector pipeline and the weight power out of the matched points.
# A matched register would be cut into a free input, and a free raw detector
# paired with a free power reaches the bound that the real pipeline cannot.
[match amq_rfi_cell]
gold-nomatch raw_*_term
gold-nomatch detector_raw
gold-nomatch detector_raw_valid
gold-nomatch detector_power
gold-nomatch detector_exponent
gold-nomatch detector_norm*
gold-nomatch square_*
gold-nomatch power_sum
gold-nomatch power_value
gold-nomatch power_high

[strategy quick]
use sat
depth 2
timeout 10

# Induction of length 3 is a full proof, because a raw detector is valid only
# in the cycle after it and its power are loaded from matched inputs
[strategy induction]
use sby
depth 3
engine smtbmc bitwuzla

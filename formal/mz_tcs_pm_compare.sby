# Modular path metric comparison, add-compare-select and best state

[options]
# The property holds from any metrics, so induction closes at once
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top mz_tcs_pm_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_pm_compare_props.sv mz_tcs_pm_formal.sv
prep -top mz_tcs_pm_formal

[files]
../rtl/mz_pkg.sv
../rtl/tcs/mz_tcs_vit_pkg.sv
../rtl/tcs/mz_tcs_acs.sv
../rtl/tcs/mz_tcs_vit_best.sv
mz_tcs_pm_compare_props.sv
mz_tcs_pm_formal.sv

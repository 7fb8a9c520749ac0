# Path metric spread of the trellis decoder

[tasks]
part0
part1
part2
part3
part4
part5
part6
part7

[options]
# Each part proves its share of the metric pairs in one symbol, from every
# pair of the cycle before
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
part0: read_slang -G PARTS=8 -G PART=0 --top mz_tcs_vit_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_pm_spread_props.sv mz_tcs_vit_formal.sv
part1: read_slang -G PARTS=8 -G PART=1 --top mz_tcs_vit_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_pm_spread_props.sv mz_tcs_vit_formal.sv
part2: read_slang -G PARTS=8 -G PART=2 --top mz_tcs_vit_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_pm_spread_props.sv mz_tcs_vit_formal.sv
part3: read_slang -G PARTS=8 -G PART=3 --top mz_tcs_vit_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_pm_spread_props.sv mz_tcs_vit_formal.sv
part4: read_slang -G PARTS=8 -G PART=4 --top mz_tcs_vit_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_pm_spread_props.sv mz_tcs_vit_formal.sv
part5: read_slang -G PARTS=8 -G PART=5 --top mz_tcs_vit_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_pm_spread_props.sv mz_tcs_vit_formal.sv
part6: read_slang -G PARTS=8 -G PART=6 --top mz_tcs_vit_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_pm_spread_props.sv mz_tcs_vit_formal.sv
part7: read_slang -G PARTS=8 -G PART=7 --top mz_tcs_vit_formal mz_pkg.sv mz_tcs_vit_pkg.sv mz_tcs_branch.sv mz_tcs_acs.sv mz_tcs_vit_best.sv mz_tcs_vit_store.sv mz_tcs_traceback.sv mz_tcs_descrambler.sv mz_tcs_viterbi.sv mz_tcs_pm_spread_props.sv mz_tcs_vit_formal.sv
prep -top mz_tcs_vit_formal

[files]
../rtl/mz_pkg.sv
../rtl/tcs/mz_tcs_vit_pkg.sv
../rtl/tcs/mz_tcs_branch.sv
../rtl/tcs/mz_tcs_acs.sv
../rtl/tcs/mz_tcs_vit_best.sv
../rtl/tcs/mz_tcs_vit_store.sv
../rtl/tcs/mz_tcs_traceback.sv
../rtl/tcs/mz_tcs_descrambler.sv
../rtl/tcs/mz_tcs_viterbi.sv
mz_tcs_pm_spread_props.sv
mz_tcs_vit_formal.sv

# ============================================================================
# m55_equal.sby : Equivalence proof of mutant m55 on aw_qk
# ============================================================================
# Write the gate copy first, from the top of the tree, then run sby in
# dv/mutants:
#   python3 dv/mutants/run.py apply dv/mutants/mutants.tsv m55 build/mutants/m55

[tasks]
base     b16 bounded
step     b16 induction
base_i8  i8  bounded
step_i8  i8  induction

[options]
bounded: mode bmc
bounded: depth 46
induction: mode bmc
induction: depth 1

[engines]
smtbmc bitwuzla

[script]
b16: read_slang -I include --top m55_seen -G ROWS=2 aw_fp_add.v aw_fp_bf16_mul.v aw_fp_kv8_to_bf16.v aw_fp_max.v aw_fp_mul.v aw_qk_qregs.v aw_qk_tree.v aw_qk_row.v aw_qk.v m55_seen.sv
i8: read_slang -I include --top m55_seen -G ROWS=2 -G VARIANT=1 aw_fp_add.v aw_fp_bf16_mul.v aw_fp_kv8_to_bf16.v aw_fp_max.v aw_fp_mul.v aw_qk_qregs.v aw_qk_tree.v aw_qk_row.v aw_qk.v m55_seen.sv
script m55_copy.ys
rename m55_seen gold
hierarchy -top gold
design -stash gold
b16: read_slang -I include --top m55_seen -G ROWS=2 aw_fp_add.v aw_fp_bf16_mul.v aw_fp_kv8_to_bf16.v aw_fp_max.v aw_fp_mul.v aw_qk_qregs.v aw_qk_tree.v aw_qk_row.v aw_qk_gate.v m55_seen.sv
i8: read_slang -I include --top m55_seen -G ROWS=2 -G VARIANT=1 aw_fp_add.v aw_fp_bf16_mul.v aw_fp_kv8_to_bf16.v aw_fp_max.v aw_fp_mul.v aw_qk_qregs.v aw_qk_tree.v aw_qk_row.v aw_qk_gate.v m55_seen.sv
script m55_copy.ys
rename m55_seen gate
hierarchy -top gate
design -copy-from gold -as gold gold
bounded: equiv_make -make_assert -blacklist m55_unpaired.txt gold gate equiv
induction: equiv_make -blacklist m55_unpaired.txt gold gate equiv
hierarchy -top equiv
induction: equiv_simple -seq 2
induction: equiv_induct -seq 45
induction: equiv_status -assert
induction: equiv_remove

[files]
../../rtl/include
../../rtl/lib/aw_fp_add.v
../../rtl/lib/aw_fp_bf16_mul.v
../../rtl/lib/aw_fp_kv8_to_bf16.v
../../rtl/lib/aw_fp_max.v
../../rtl/lib/aw_fp_mul.v
../../rtl/units/aw_qk_qregs.v
../../rtl/units/aw_qk_tree.v
../../rtl/units/aw_qk_row.v
../../rtl/units/aw_qk.v
aw_qk_gate.v ../../build/mutants/m55/root/rtl/units/aw_qk.v
m55_seen.sv
m55_copy.ys
m55_unpaired.txt

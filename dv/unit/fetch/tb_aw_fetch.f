+incdir+rtl/include
rtl/units/aw_fetch.v
dv/checkers/aw_fetch_sva.sv
dv/checkers/aw_fetch_bind.sv
dv/unit/fetch/tb_aw_fetch.sv
dv/unit/fetch/tb_aw_fetch_i8.sv

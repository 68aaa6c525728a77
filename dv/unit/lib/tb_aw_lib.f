+incdir+rtl/include
rtl/lib/macros/fakeram7_256x256.v
rtl/lib/macros/fakeram7_64x256.v
rtl/lib/aw_lib_rst_sync.v
rtl/lib/aw_lib_fifo.v
rtl/lib/aw_lib_ram_sp.v
dv/checkers/aw_lib_fifo_sva.sv
dv/checkers/aw_lib_ram_sp_sva.sv
dv/checkers/aw_binds.sv
dv/unit/lib/tb_aw_lib.sv

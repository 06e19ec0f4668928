rtl/sgb_pkg.sv
rtl/common/sgb_ram_pkg.sv
rtl/common/sgb_secded_enc.sv
rtl/common/sgb_secded_dec.sv
rtl/common/sgb_fifo.sv
rtl/common/sgb_ecc_inject.sv
rtl/common/sgb_scrub_walker.sv
rtl/common/sgb_reset_sync.sv
rtl/common/sgb_ram_1rw.sv
rtl/common/sgb_ram_read_hold.sv
rtl/common/sgb_ram_1rw_macro.sv
rtl/common/sgb_ram_1rw_tile.sv
rtl/common/sgb_ram_1r1w.sv
rtl/common/sgb_ram_1r1w_macro.sv
rtl/common/sgb_ram_1r1w_tile.sv
rtl/common/asap7/fakeram7_128x64.sv
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeram7_256x256.sv
rtl/common/asap7/fakeram_256x128.sv
rtl/common/asap7/fakeram_32x46.sv
rtl/common/asap7/fakeram_64x22.sv
rtl/common/asap7/fakeregfile_128x64.sv
rtl/common/asap7/fakeregfile_32x46.sv
dv/unit/common/tb_common.sv

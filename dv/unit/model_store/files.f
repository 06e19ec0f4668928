rtl/sgb_pkg.sv
rtl/model/sgb_crc32.sv
rtl/model/sgb_model_store.sv
+incdir+dv/unit
dv/unit/model_store/tb_model_store.sv

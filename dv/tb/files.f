dv/tb/tb_mac_source.sv
dv/tb/tb_sink.sv
dv/tb/tb_axil_host.sv
dv/tb/tb_top.sv
+incdir+dv/formal dv/formal/sgb_fault_queue_props.sv
-f dv/formal/context_props.f

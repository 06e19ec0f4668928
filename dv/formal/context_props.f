+incdir+dv/formal
dv/formal/sgb_context_map_props.sv
dv/formal/sgb_context_props.sv

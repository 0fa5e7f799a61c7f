rtl/ctrl/pmr_move_mux.v
dv/sva/pmr_move_mux_checker.sv
dv/formal/pmr_formal_move_mux.sv
dv/formal/sim/pmr_formal_move_mux_tb.sv

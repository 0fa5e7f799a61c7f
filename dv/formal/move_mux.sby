[options]
mode prove
timeout 600
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . pmr_move_mux.v pmr_formal_move_mux.sv --top pmr_formal_move_mux
prep -top pmr_formal_move_mux

[files]
rtl/ctrl/pmr_move_mux.v
rtl/include/pmr_defs.vh
dv/formal/pmr_formal_move_mux.sv

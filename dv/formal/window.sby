[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . pmr_window_ctrl.v pmr_formal_window.sv --top pmr_formal_window
prep -top pmr_formal_window

[files]
rtl/track/pmr_window_ctrl.v
rtl/include/pmr_trk_defs.vh
dv/formal/pmr_formal_window.sv

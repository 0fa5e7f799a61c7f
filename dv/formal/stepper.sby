[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . pmr_sync_bit.v pmr_pi_out.v pmr_stepper.v pmr_formal_stepper.sv --top pmr_formal_stepper
prep -top pmr_formal_stepper

[files]
rtl/common/pmr_sync_bit.v
rtl/step/pmr_pi_out.v
rtl/step/pmr_stepper.v
rtl/include/pmr_defs.vh
rtl/include/pmr_gray.vh
dv/formal/pmr_formal_stepper.sv

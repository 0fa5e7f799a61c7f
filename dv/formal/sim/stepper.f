rtl/common/pmr_sync_bit.v
rtl/step/pmr_pi_out.v
rtl/step/pmr_stepper.v
dv/sva/pmr_pi_checker.sv
dv/sva/pmr_stepper_checker.sv
dv/formal/pmr_formal_stepper.sv
dv/formal/sim/pmr_formal_stepper_tb.sv

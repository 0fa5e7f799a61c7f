UNIT_NAME = stepper
UNIT_TOP = pmr_stepper_tb
UNIT_VFILES = \
	rtl/common/pmr_sync_bit.v \
	rtl/step/pmr_pi_out.v \
	rtl/step/pmr_stepper.v \
	dv/sva/pmr_pi_checker.sv \
	dv/sva/pmr_stepper_checker.sv \
	dv/unit/stepper/pmr_stepper_tb.v
UNIT_CPP = dv/unit/stepper/stepper_tb.cpp

UNIT_NAME = regs
UNIT_TOP = pmr_apb_regs
UNIT_VFILES = \
	rtl/ctrl/pmr_reg_config.v \
	rtl/ctrl/pmr_reg_status.v \
	rtl/ctrl/pmr_apb_regs.v \
	dv/sva/pmr_w1c_checker.sv \
	dv/sva/pmr_apb_checker.sv
UNIT_CPP = dv/unit/regs/regs_tb.cpp

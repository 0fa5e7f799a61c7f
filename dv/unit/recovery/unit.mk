UNIT_NAME = recovery
UNIT_TOP = pmr_recovery
UNIT_VFILES = \
	rtl/ctrl/pmr_recovery.v \
	dv/sva/pmr_recovery_checker.sv
UNIT_CPP = dv/unit/recovery/recovery_tb.cpp

UNIT_NAME = tone_mon
UNIT_TOP = pmr_tone_mon
UNIT_VFILES = \
	rtl/common/pmr_sync_bit.v \
	rtl/cal/pmr_tone_mon.v
UNIT_CPP = \
	dv/unit/tone_mon/tone_mon_tb.cpp \
	dv/ref/cal_ref.cpp

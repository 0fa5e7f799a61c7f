UNIT_NAME = tracker
UNIT_TOP = tracker_tb_top
UNIT_VFILES = \
	rtl/track/pmr_track_ram.v \
	rtl/track/pmr_track_fetch.v \
	rtl/track/pmr_track_probe.v \
	rtl/track/pmr_track_acc.v \
	rtl/track/pmr_track_lane.v \
	rtl/track/pmr_window_ctrl.v \
	rtl/track/pmr_track_seq.v \
	dv/unit/tracker/tracker_tb_top.v
UNIT_CPP = dv/unit/tracker/tb_tracker.cpp
UNIT_ARGS ?= +seed=1 +windows=2000

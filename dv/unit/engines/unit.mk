UNIT_NAME = engines
UNIT_TOP = pmr_engines_tb
UNIT_VFILES = \
	rtl/train/pmr_run_search.v \
	rtl/train/pmr_sweep_seq.v \
	rtl/train/pmr_lane_moves.v \
	rtl/train/pmr_wl_engine.v \
	rtl/train/pmr_eye_trainer.v \
	rtl/train/pmr_match_count.v \
	rtl/train/pmr_train_port.v \
	dv/sva/pmr_train_checker.sv \
	dv/unit/engines/pmr_engines_tb.v
UNIT_CPP = dv/unit/engines/engines_tb.cpp

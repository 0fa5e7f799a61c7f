# LAYOUT UNITS
# The block is laid out one unit at a time, each from its own top module
# (pmr_UNIT). Together they hold every module below pmr_top but the reset
# synchronizers. The stepper and its output stage are laid out once for
# their 13 identical instances. The last unit is the whole block, which also
# holds the logic of pmr_top itself.
LAYOUT_UNITS := watchdog move_mux cal_ctrl boot_seq table apb_regs tone_mon \
	cal_counter lin_builder pi_out stepper train_port wl_engine eye_trainer \
	recovery drift_tracker top

# Units that hold the table SRAM
SRAM_UNITS := table top

# CORE UTILIZATION
# The power ring needs a core of about 100 um, so the smallest units are
# spread thinner.
unit_utilization = $(if $(filter pi_out,$(1)),8,45)

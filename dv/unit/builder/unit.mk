UNIT_NAME = builder
UNIT_TOP = builder_tb_top
UNIT_VFILES = \
	rtl/table/pmr_lin_merge.v \
	rtl/table/pmr_lin_builder.v \
	rtl/table/pmr_table_ram.v \
	rtl/table/pmr_table.v \
	dv/sim/RM_IHPSG13_1P_1024x32_c2_bm_bist.v \
	dv/sva/pmr_table_checker.sv \
	dv/unit/builder/builder_tb_top.v
UNIT_CPP = dv/unit/builder/tb_builder.cpp
UNIT_ARGS ?= +seed=1 +builds=200

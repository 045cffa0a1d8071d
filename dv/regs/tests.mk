# register block and record stream, on the block's own testbench
REGS_MAP = $(BUILD)/regs/$(1)/regmap.svh
regs_map_cmd = mkdir -p $(BUILD)/regs/$(1) && \
  $(PYTHON) dv/regs/regmap.py --header sw/cbm_regs.h --build $(1) --out $(call REGS_MAP,$(1))

TESTS += regs_unit_small
regs_unit_small_CMD = $(call regs_map_cmd,small) && \
  $(call sim_cmd,dv/regs/regs_tb.f,tb_regs,1,+incdir+$(BUILD)/regs/small)

TESTS += regs_unit_large
regs_unit_large_CMD = $(call regs_map_cmd,large) && \
  $(call sim_cmd,dv/regs/regs_tb.f,tb_regs,2,+incdir+$(BUILD)/regs/large +define+LARGE)

# the header against the register tables of the specification
TESTS += regs_header_doc
regs_header_doc_CMD = $(PYTHON) dv/regs/regmap.py --header sw/cbm_regs.h --doc doc/spec/registers.rst

# register map, errors, commit, stream and block reset at the small build's top
TESTS += regs_top
regs_top_CMD = $(call regs_map_cmd,small) && \
  $(call sim_cmd,dv/regs/regs_top_tb.f,tb_regs_top,3,+incdir+$(BUILD)/regs/small)

# pulse table and window writes cut by the block reset in the macro's setup and hold windows
TESTS += regs_top_table_reset
regs_top_table_reset_CMD = $(call regs_map_cmd,small) && \
  $(call sim_cmd,dv/regs/regs_top_tb.f,tb_regs_top,8,+incdir+$(BUILD)/regs/small +table_reset)

# the same testbench with the register block and the stream started from random state
TESTS += regs_unit_random
regs_unit_random_CMD = $(call regs_map_cmd,small) && \
  $(call sim_cmd_random,dv/regs/regs_tb.f,tb_regs,4,+incdir+$(BUILD)/regs/small,cbm_regs) && \
  $(call sim_cmd_random,dv/regs/regs_tb.f,tb_regs,5,+incdir+$(BUILD)/regs/small,cbm_record) && \
  $(call sim_cmd_random,dv/regs/regs_tb.f,tb_regs,6,+incdir+$(BUILD)/regs/small,cbm_regs_shadow) && \
  $(call sim_cmd_random,dv/regs/regs_tb.f,tb_regs,7,+incdir+$(BUILD)/regs/small,cbm_regs_status)

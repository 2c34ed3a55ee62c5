# Register file and frame sequencer with stubbed units, two random initial states
UNIT_TESTS += unit-regs

unit-regs:
	$(call tmk_sim,unit-regs,tb_regs,rtl/tmk_pkg.sv rtl/tmk_regs.sv dv/unit/regs/tb_regs.sv)
	$(BUILD)/unit-regs/Vtb_regs +verilator+rand+reset+2 +verilator+seed+2

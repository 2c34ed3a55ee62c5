# RAM wrappers: simulation model and ASAP7 mapping on macro stand-ins
RAM_TB := dv/unit/ram/tb_ram_check.sv dv/unit/ram/tb_tmk_ram.sv

UNIT_TESTS += unit-ram-sim unit-ram-syn

unit-ram-sim:
	$(call tmk_sim,unit-ram-sim,tb_tmk_ram,rtl/tmk_ram_sp.sv $(RAM_TB))

unit-ram-syn:
	$(call tmk_sim,unit-ram-syn,tb_tmk_ram,syn/asap7/tmk_ram_sp.sv dv/unit/ram/tb_fakeram7.sv \
	  dv/unit/ram/tb_fakeram7_macros.sv $(RAM_TB))

+define+SYNTHESIS
rtl/common/crw_ram_sp.sv
rtl/common/crw_ram_1r1w.sv
dv/gate/asap7_macros_sim.v
dv/unit/ram_synth/tb_ram_synth.sv

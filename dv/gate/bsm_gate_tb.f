rtl/bsm_pkg.sv
dv/tb/bsm_ref_pkg.sv
dv/tb/bsm_apb_mailbox_pkg.sv
dv/tb/bsm_tb_mem_pkg.sv
dv/tb/bsm_imem_model.sv
dv/tb/bsm_dmem_model.sv
dv/gate/bsm_gate_sram_1rw.sv
dv/gate/fakeram_256x64.sv
dv/gate/fakeram7_256x32.sv
dv/gate/fakeregfile_128x64.sv
dv/gate/bsm_gate_tb.sv

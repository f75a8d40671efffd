# Boyle-SMT core constraints, units of the ASAP7 libraries (ps)

set clock_period 2353
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# Synchronous data ports
set data_inputs [get_ports {ifetch_req_ready_i ifetch_rsp_valid_i ifetch_rsp_data_i* ifetch_rsp_error_i
  dmem_req_ready_i dmem_rsp_valid_i dmem_rsp_id_i* dmem_rsp_rdata_i* dmem_rsp_error_i boot_addr_i*
  psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# Interrupt wires enter through two-flop synchronizers and may come from another clock domain
set_false_path -from [get_ports {irq_timer_i* irq_software_i* irq_external_i*}]

# The reset tree is built after placement, so reset is not timed before it
set_false_path -from [get_ports rst_ni]

set_load 2.0 [all_outputs]

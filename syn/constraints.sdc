# Clocks. The two clocks come from one reference with an exact 13:1 ratio but an
# unknown phase, so every crossing goes through a synchronizer and the clocks are
# treated as asynchronous.
set core_period 1879.8
set sample_period [expr {13 * $core_period}]

create_clock -name clk_core -period $core_period [get_ports clk_core]
create_clock -name clk_sample -period $sample_period [get_ports clk_sample]
set_clock_groups -asynchronous -group {clk_core} -group {clk_sample}

# Port delays, separate minimum and maximum
set rf_ports [get_ports {rf_l1_i* rf_l1_q* rf_l2_i* rf_l2_q* rf_l5_i* rf_l5_q*}]

set_input_delay -clock clk_sample -max [expr {0.4 * $sample_period}] $rf_ports
set_input_delay -clock clk_sample -min [expr {0.05 * $sample_period}] $rf_ports

set core_inputs [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid
  s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid s_axil_araddr* s_axil_arprot*
  s_axil_rready m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp*}]
set_input_delay -clock clk_core -max [expr {0.3 * $core_period}] $core_inputs
set_input_delay -clock clk_core -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk_core -max [expr {0.3 * $core_period}] [all_outputs]
set_output_delay -clock clk_core -min [expr {0.0}] [all_outputs]

# Asynchronous inputs. The resets are asserted asynchronously and released through
# synchronizers, and event_in is an asynchronous input.
set_false_path -from [get_ports {rst_core_n rst_sample_n event_in}]

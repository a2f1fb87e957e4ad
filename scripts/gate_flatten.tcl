# =============================================================================
# gate_flatten.tcl : netlist to flat gates for Verilator
# =============================================================================

yosys -import

set netlist $::env(GATE_NETLIST)
set output  $::env(GATE_FLAT)
set library $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Cell functions
# The Liberty files of the synthesis corner give every standard cell its
# function, flops included. The macros stay black boxes and take their
# simulation models from rtl/macros in the Verilator build.
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty -ignore_miss_func $library/asap7sc7p5t_$group
}
foreach macro [glob $library/fakeram*.lib $library/fakeregfile*.lib] {
  read_liberty -lib $macro
}

# Netlist
read_verilog $netlist
hierarchy -check -top tmb_top
setattr -mod -unset keep_hierarchy *
flatten -noscopeinfo

# Constants and merges
# Tie cells and the unused set or reset pin of a flop fold away here, so the
# flops of one reset share one trigger. Flops are never merged (-keepdc),
# because each one starts from its own random value. A flop whose output
# drives nothing after flattening is removed with the rest of its dead logic.
opt -keepdc -nosdff -nodffe

# Every cell is a gate, a flop or a macro, and every net used has a driver
select -assert-none t:* t:\$_*_ %d t:fakeram* %d t:fakeregfile* %d
check -assert
stat
write_verilog -noattr $output

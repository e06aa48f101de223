# One module of a mapped netlist rewritten as plain gates and flops
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM

# CELL FUNCTIONS
# The Liberty files give every logic cell its function. The sequential library does not load
# (its clock gates have no function), so the flops come from the Verilog models.
yosys read_liberty -lib -setattr gls_cell $lib_dir/fakeregfile_128x64.lib $lib_dir/fakeregfile_64x64.lib
foreach lib {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
  yosys read_liberty -setattr gls_cell $lib_dir/asap7sc7p5t_$lib.lib.gz
}
yosys read_verilog -setattr gls_cell {*}$::env(GLS_FLOPS)

# NETLIST MODULE
# Instances of the other netlist modules stay as they are
yosys read_verilog $::env(GLS_PART)
yosys proc

# Cells without names leave no names of their pins, so only the nets of the netlist keep theirs
yosys rename -hide t:*_ASAP7_75t_R
yosys flatten -noscopeinfo
yosys delete A:gls_cell
yosys opt_clean
yosys write_verilog -noattr $::env(GLS_OUT)

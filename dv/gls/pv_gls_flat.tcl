# Rewrites one module of a mapped netlist as plain gates and flops
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM

# CELL LIBRARY
# Without GLS_PART the cell models are built once and saved for the runs on each module. Every
# logic cell takes its function from its Liberty file, and ABC maps that function alone to the
# fewest simple gates, since Verilator's memory grows with the gate count. The sequential library
# does not load (its clock gates have no function), so the flops come from the Verilog models.
if {![info exists ::env(GLS_PART)]} {
  yosys read_liberty -lib -setattr gls_cell $lib_dir/fakeregfile_128x64.lib $lib_dir/fakeregfile_64x64.lib
  foreach lib {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120} {
    yosys read_liberty -setattr gls_cell $lib_dir/asap7sc7p5t_$lib.lib.gz
  }
  yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX,AOI3,OAI3,AOI4,OAI4
  yosys read_verilog -setattr gls_cell {*}$::env(GLS_FLOPS)
  yosys proc
  yosys opt_clean
  yosys write_rtlil $::env(GLS_CELL_LIB)
  return
}

# NETLIST MODULE
# Instances of the other netlist modules stay as they are
yosys read_rtlil $::env(GLS_CELL_LIB)
yosys read_verilog $::env(GLS_PART)

# Cells without names leave no names of their pins, so only the nets of the netlist keep theirs
yosys rename -hide t:*_ASAP7_75t_R
yosys flatten -noscopeinfo
yosys delete A:gls_cell
yosys opt_clean
yosys write_verilog -noattr $::env(GLS_OUT)

# Whole-block read with one module per shape

yosys -import

# Read the cells and macros
read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(LIB_FILES)
read_liberty -overwrite -setattr liberty_cell -unit_delay -wb -ignore_miss_func -ignore_buses {*}$::env(LIB_FILES)

# Elaborate every kept module alone and keep only its ports
# The block read below finds the module already defined and takes its port
# widths from it.
set common_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --allow-toplevel-iface-ports {*}$::env(VERILOG_DEFINES)]
foreach module {gr_ram_rf_group gr_ram_sp_group fakeregfile_128x64 fakeram7_2048x39} {
  lappend common_args --blackboxed-module $module
}
foreach module $::env(SHAPE_MODULES) {
  read_slang {*}$common_args --top $module {*}$::env(VERILOG_FILES)
  blackbox $module
  delete =* =A:blackbox %d =A:whitebox %d

  # Mark it as kept hierarchy
  # The hierarchy pass of synthesis stops on a black box without a cost, and
  # the gates of a kept module count toward no parent.
  setattr -mod -set keep_hierarchy 1 =$module
}

# Elaborate with the tile groups and kept modules left as black boxes
# The front end makes one module per instance, so the thousands of groups of
# the full-size block would each be synthesized on their own. Each group
# shape and each kept module is synthesized once as its own unit instead.
set slang_args [list {*}$common_args --top $::env(DESIGN_NAME)]
foreach module $::env(SHAPE_MODULES) {
  lappend slang_args --blackboxed-module $module
}
dict for {key value} $::env(VERILOG_TOP_PARAMS) {
  lappend slang_args -G "$key=$value"
}
read_slang {*}$slang_args {*}$::env(VERILOG_FILES)
setattr -unset init

# Give every shape a module of its own
set raw $::env(RESULTS_DIR)/block_raw.il
set fixed $::env(RESULTS_DIR)/block_shapes.il
write_rtlil $raw
exec python3 $::env(SYN_DIR)/block_shapes.py $raw $fixed $::env(RESULTS_DIR)/block_shapes.txt \
  {*}$::env(SHAPE_MODULES) >@ stdout
design -reset
read_rtlil $fixed
file delete $raw $fixed

hierarchy -check -top $::env(DESIGN_NAME)
opt_clean -purge
write_rtlil $::env(BLOCK_READ_OUT)

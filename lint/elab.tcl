# Elaboration checks of one block for make elab: an unintended latch, an
# undriven or multiply driven net, or a combinational loop each stops Yosys
# with an error. Arguments: the block's top module, the output stem, then -G
# overrides.
set block [lindex $argv 0]
set out [lindex $argv 1]
yosys read_slang -D SYNTHESIS -f rtl/$block.f --top $block {*}[lrange $argv 2 end]
yosys hierarchy -check -top $block
yosys proc
# Every register of the block is an edge-triggered flop; a latch is a slip.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# Loops and driver conflicts can cross unit boundaries: look after flatten.
yosys flatten
yosys check -assert
yosys scc -expect 0
# read_slang drives a variable that nothing assigns with x (or z), which check
# counts as a driver; after opt_clean such a net is a module-level connect to
# a constant holding x or z, while x inside cells (out-of-range array reads,
# don't-care defaults) stays in the cells.
yosys opt_clean
yosys write_rtlil $out.il
set rtlil [open $out.il]
set undriven [lsearch -all -inline -regexp [split [read $rtlil] "\n"] {^  connect .*[0-9]+'[01]*[xz]}]
close $rtlil
if {[llength $undriven]} {
  error "undriven nets:\n[join $undriven \n]"
}

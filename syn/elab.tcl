set build [lindex $argv 0]
set top [lindex $argv 1]
set files [list]
set fh [open rtl/$build.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} {
    lappend files $line
  }
}
close $fh

yosys read_slang --top $top {*}$files
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# defaults overridden later in a process leave undefined mux inputs, not undriven nets
yosys opt_expr -mux_undef

# dead wires, such as those left by function arguments, are not nets of the design
yosys opt_clean

# latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert -noinit

# check covers used nets without a driver; undriven outputs are caught here
yosys setundef -undriven -anyseq o:*
yosys select -assert-none t:\$anyseq
yosys scc -select
yosys select -assert-none %

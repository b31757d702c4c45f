# Elaboration checks
yosys -import

set build $::env(KW_BUILD)
set file_list $::env(KW_FILE_LIST)
set top [expr {[info exists ::env(KW_TOP)] ? $::env(KW_TOP) : "kw_top"}]
set failed 0

proc say {text} {
  puts "elab: $text"
  flush stdout
}

# Elaborate with the behavioral RAM
say "reading $file_list at $build, top $top"
set start [clock seconds]
read_slang -f $file_list --top $top -D KW_BUILD=$build --ignore-assertions --unroll-limit 100000 \
  --keep-hierarchy
hierarchy -check -top $top
set modules [llength [regexp -all -inline -line {^  \S+$} [tee -q -s result.string ls]]]
say "hierarchy complete, $modules modules, no missing module"

yosys proc
say "processes converted in [expr {[clock seconds] - $start}] s"
tee -q -o [file join [file dirname $::env(KW_LOG)] stat.txt] stat

# Refuse undriven and multiply driven nets and combinational loops
# Each module is checked on its own to bound the memory. A loop through several units is
# left to Verilator lint, which reports it as UNOPTFLAT.
set report [tee -q -s result.string check]
if {![regexp {Found and reported (\d+) problems} $report -> problems]} {
  say "FAILED check: no problem count in the check report"
  set failed 1
} elseif {$problems > 0} {
  say "FAILED check: $problems undriven or multiply driven nets or combinational loops"
  foreach line [split $report "\n"] {
    if {[string match "Warning:*" $line]} {
      puts "    $line"
    }
  }
  set failed 1
} else {
  say "no undriven net, no multiply driven net, no combinational loop"
}

# Refuse latches
set latch_cells {t:$dlatch t:$adlatch t:$sr t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*}
set latches [tee -q -s result.string select -list {*}$latch_cells]
if {[string trim $latches] ne ""} {
  say "FAILED: latches found"
  foreach latch [split [string trim $latches] "\n"] {
    puts "    $latch"
  }
  set failed 1
} else {
  say "no latch"
}

# Refuse registers that rely on an initial value
set initialized [tee -q -s result.string select -list w:* a:init %i]
if {[string trim $initialized] ne ""} {
  say "FAILED: nets with an initial value"
  foreach net [split [string trim $initialized] "\n"] {
    puts "    $net"
  }
  set failed 1
} else {
  say "no register relies on an initial value"
}

say "finished in [expr {[clock seconds] - $start}] s"
if {$failed} {
  say "FAILED"
  exit 1
}
say "PASSED"

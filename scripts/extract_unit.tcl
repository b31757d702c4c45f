# Netlist of one unit as kw_top elaborates it
yosys -import

set unit $::env(KW_UNIT)
set build $::env(KW_BUILD)
set output $::env(KW_OUTPUT)
set memory_lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib

# kw_front is the front-end units together, both lines' kw_ingress and the line arbiter included,
# so that the paths through beat_t and split_t are timed whole
set front_units {kw_ingress kw_arbiter kw_msgsplit kw_extract}
set kept [expr {$unit eq "kw_front" ? $front_units : [list $unit]}]

# Replace every other unit with an empty module of the same header, which keeps the elaboration
# small, and read the RAM tiles as black boxes
set stub_file [file rootname $output]_stubs.sv
set stubs [open $stub_file w]
set sources {}
set fp [open $::env(KW_FILE_LIST)]
foreach line [split [read $fp] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line] || [string match "#*" $line]} {
    continue
  }
  set name [file rootname [file tail $line]]
  if {[lsearch -exact $kept $name] >= 0 || [lsearch -exact $::env(KW_UNITS) $name] < 0} {
    lappend sources $line
    continue
  }
  set source [open $line]
  set text [read $source]
  close $source
  set first [string first "module " $text]
  set last [string first ");" $text $first]
  if {$first < 0 || $last < 0} {
    puts "extract: no module header in $line"
    exit 1
  }
  set header [string range $text $first [expr {$last + 1}]]
  puts $stubs $header
  foreach {match port} [regexp -all -inline -line {^\s*output\s+.*?(\w+)\s*,?\s*$} $header] {
    puts $stubs "  assign $port = '0;"
  }
  puts $stubs "endmodule\n"
}
close $fp
close $stubs
lappend sources $stub_file

read_liberty -lib $memory_lib
read_slang -I rtl {*}$sources --top kw_top -D KW_BUILD=$build -D KW_RAM_MACRO \
  --keep-hierarchy --ignore-assertions --unroll-limit 100000

# Find the instances of each kept unit. The two kw_ingress instances are alike, so a unit on its
# own is taken from its first instance.
set modules {}
set found {}
foreach line [split [tee -q -s result.string ls] "\n"] {
  set name [string trim $line]
  foreach kept_unit $kept {
    if {[string match "${kept_unit}\$kw_top.*" $name]} {
      if {$unit eq "kw_front" || [lsearch -exact $found $kept_unit] < 0} {
        lappend modules $name
      }
      lappend found $kept_unit
    }
  }
}
if {[llength [lsort -unique $found]] != [llength $kept]} {
  puts "extract: expected an instance of each of $kept in kw_top, found [lsort -unique $found]"
  exit 1
}

proc selected {selection} {
  set listed [string trim [tee -q -s result.string select -list {*}$selection]]
  return [expr {$listed eq "" ? {} : [split $listed "\n"]}]
}

# Keep the subtree under the unit name, flattened except for the per-tree, per-group and per-lane
# blocks, which synthesis then maps one at a time instead of as one netlist of several hundred
# thousand cells. The front-end instances are first moved into a module of their own, whose ports
# are the kw_top nets that they share with the rest.
set kept_types {kw_node_tree kw_binner_group kw_feature_lane}

if {$unit eq "kw_front"} {
  hierarchy -top kw_top
  yosys proc
  set cells [lmap module $modules {string cat "kw_top/t:" $module}]
  submod -name kw_front {*}$cells
  hierarchy -top kw_front
  set module kw_front
} else {
  set module [lindex $modules 0]
  hierarchy -top $module
}
set blocks {}
foreach name [split [string trim [tee -q -s result.string ls]] "\n"] {
  set name [string trim $name]
  set type [lindex [split $name \$] 0]
  if {[lsearch -exact $kept_types $type] >= 0} {
    setattr -mod -set keep_hierarchy 1 $name
    lappend blocks $name
  }
}
flatten -noscopeinfo
if {$module ne $unit} {
  yosys rename $module $unit
}
yosys proc

# Lower the mux cells that the flow's Verilog reader does not know
bwmuxmap
bmuxmap
demuxmap
opt_clean

# Keep the register copies
# A variable marked (* keep *) in the RTL is a register copy of a broadcast. Synthesis merges flops
# that share their inputs, so the flops that drive such a variable get the keep attribute, and the
# netlist is written with its attributes.
set copies [selected {a:keep %x:+[Q] t:$*dff* %i}]
if {[llength $copies]} {
  setattr -set keep 1 a:keep %x:+\[Q\] t:\$*dff* %i
}
puts "extract: [llength $copies] flop cells kept as register copies"

# Count what the flow must find again: flop bits, RAM tiles and memories. A memory is written as an
# array, which the flow maps to flops up to SYNTH_MEMORY_MAX_BITS and refuses beyond. Every kept
# block still has one instance here.
set flop_bits 0
foreach flop [selected {t:$*dff* t:$*dlatch* t:$sr}] {
  lassign [split $flop /] module cell
  incr flop_bits [rtlil::get_param -uint $module $cell WIDTH]
}
set tiles [llength [selected t:fakeregfile_128x64]]
set memories [llength [selected {t:$mem* t:$memrd* t:$memwr* t:$meminit*}]]
set ports [lmap port [selected $unit/x:*] {lindex [split $port /] 1}]
puts "extract: $unit has $flop_bits flop bits, $tiles RAM tiles, $memories memory cells"
puts "extract: ports [lsort $ports]"

# Merge kept blocks with identical bodies, so that each is mapped once. Source locations and
# generated names are dropped first, because they differ between otherwise identical copies.
if {[llength $blocks]} {
  setattr -unset src
  setattr -mod -unset src
  yosys rename -enumerate
  set bodies [dict create]
  set merged 0
  foreach name $blocks {
    set type [lindex [split $name \$] 0]
    set text [tee -q -s result.string dump $name]
    set body [string range $text [string first "\n" $text [string first "module " $text]] end]
    if {[dict exists $bodies $type $body]} {
      chtype -map $name [dict get $bodies $type $body]
      delete $name
      incr merged
    } else {
      dict set bodies $type $body $name
    }
  }

  # Give each remaining block a short name
  foreach type [dict keys $bodies] {
    set index 0
    foreach {body name} [dict get $bodies $type] {
      set short [expr {[dict size [dict get $bodies $type]] == 1 ? $type : "${type}_$index"}]
      chtype -map $name $short
      yosys rename $name $short
      incr index
    }
  }
  puts "extract: [llength $blocks] kept blocks, $merged merged into an identical one"
}

# Write the keep attributes alone, so that the flow reads the same logic as without attributes
foreach attribute {src hdlname full_case parallel_case unused_bits} {
  setattr -unset $attribute
}
foreach attribute {src top keep_hierarchy} {
  setattr -mod -unset $attribute
}
write_verilog $output
set fp [open $output]
set netlist [read $fp]
close $fp

# Restore the comment form of parallel_case that the writer uses without attributes
set netlist [regsub -all {\(\* parallel_case \*\)\n\s*(casez? \([^)]*\))} $netlist \
  {\1 // synopsys parallel_case}]
set fp [open $output w]
puts -nonewline $fp $netlist
close $fp
set others [regexp -all -inline {\(\*(?!\s*keep\s*=)[^*]*\*\)} $netlist]
if {[llength $others]} {
  puts "extract: attributes other than keep in the netlist: [lsort -unique $others]"
  exit 1
}
puts "extract: $unit written to $output"

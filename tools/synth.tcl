# arguments
set required {top files include sdc out threads cell_libs macro_libs dont_use}
foreach word $argv {
    if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
        error "synth.tcl: expected key=value, got '$word'"
    }
    set option($key) $value
}
foreach key $required {
    if {![info exists option($key)]} {
        error "synth.tcl: missing argument $key="
    }
}
set out $option(out)

# file lists name one path a line, with // or # comments and nested -f lists
proc list_files {path} {
    set files {}
    set channel [open $path r]
    set lines [split [read $channel] "\n"]
    close $channel
    foreach line $lines {
        regsub {//.*$} $line {} line
        regsub {#.*$} $line {} line
        set line [string trim $line]
        if {$line eq ""} {
            continue
        }
        if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
            lappend files {*}[list_files $nested]
        } elseif {[string match -* $line] || [string match +* $line]} {
            error "synth.tcl: $path: option '$line' is not supported in a synthesis file list"
        } else {
            lappend files $line
        }
    }
    return $files
}

# libraries, cells before macros
set_thread_count $option(threads)
read_liberty -dont_use $option(dont_use) {*}$option(cell_libs)
if {$option(macro_libs) ne ""} {
    read_liberty {*}$option(macro_libs)
}

# design
read_rtl -top $option(top) -include $option(include) {*}[list_files $option(files)]
set_design_rules -same_polarity
read_sdc $option(sdc)

synthesize

# reports
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate > $out/estimate.txt

# worst setup slack of each clock, "none" where nothing is timed
set summary {}
foreach clock [all_clocks] {
    set name [get_name $clock]
    report_checks -path_count 10 -to $clock > $out/timing_$name.txt
    set channel [open $out/timing_$name.txt r]
    set text [read $channel]
    close $channel
    if {[regexp {slack (-?[0-9.]+)} $text -> slack]} {
        lappend summary "$name $slack"
    } else {
        lappend summary "$name none"
    }
}
set channel [open $out/slack.txt w]
puts $channel [join $summary "\n"]
close $channel

write_netlist $out/$option(top).v

# Slow-corner timing and crossing audit of the um_port_crossings netlist, for make port-timing
foreach name {UM_NETLIST UM_SDC UM_LEF UM_SLOW_LIB UM_AUDIT_DIR} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "ERROR: environment variable $name is not set"
    exit 1
  }
}
set out $::env(UM_AUDIT_DIR)
foreach lef $::env(UM_LEF) {
  read_lef $lef
}
read_liberty $::env(UM_SLOW_LIB)
read_verilog $::env(UM_NETLIST)
link_design um_port_crossings
read_sdc $::env(UM_SDC)
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

set failures 0
proc fail {message} {
  puts "AUDIT FAIL: $message"
  incr ::failures
}

proc section {title} {
  puts "\n==== $title"
}

set clock_names [lsort [lmap clock [all_clocks] {get_name $clock}]]
set port_names {s_axis0 s_axis1 s_axis2 s_axis3 m_axis0 m_axis1 m_axis2 m_axis3}
if {[llength $clock_names] != 9} {
  puts "ERROR: expected clk and eight port clocks, found $clock_names"
  exit 1
}

# Crossing audit
# For each ordered pair of clocks every endpoint of a path between them must be either a first
# synchronizer stage inside a crossing, reached from one flop of the launching clock through
# buffers at most, or a reader of FIFO storage whose only startpoints in the launching clock are
# storage flops of a FIFO read on the capturing clock. A core-side output of an ingress crossing
# counts as a reader, because at integration it ends in the packer's port register.
proc port_clock {port_name} {
  foreach prefix $::port_names {
    if {[string match "${prefix}_*" $port_name]} {
      return ${prefix}_clk
    }
  }
  return clk
}

proc storage_reader_clock {cell_name} {
  if {[regexp {^g_ingress\[[0-3]\]\.u_crossing\.u_fifo\.storage} $cell_name]} {
    return clk
  }
  if {[regexp {^g_egress\[([0-3])\]\.u_crossing\.g_bank\[[01]\]\.u_fifo\.storage} $cell_name \
      -> port]} {
    return m_axis${port}_clk
  }
  return ""
}

set register_names [dict create]
foreach register [all_registers] {
  dict set register_names [get_full_name $register] 1
}

set first_stage_count 0
set reader_count 0
set pair_count 0
foreach from $clock_names {
  set from_registers [all_registers -clock [get_clocks $from]]
  set from_register_names [dict create]
  foreach register $from_registers {
    dict set from_register_names [get_full_name $register] 1
  }
  foreach to $clock_names {
    if {$from eq $to} {
      continue
    }
    incr pair_count

    # The report lists every endpoint once, and each of its lines must be understood
    set report_file $out/crossing_${from}_${to}.txt
    report_checks -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 3 > $report_file
    set handle [open $report_file]
    set listed {}
    foreach line [split [read $handle] "\n"] {
      if {[regexp {^\s*$} $line] || [regexp {^-+$} $line] ||
          [regexp {^(max_delay/setup group|Endpoint|\s+Required|No paths found)} $line]} {
        continue
      }
      if {[regexp {^(\S+) \(\S+\)\s+-?[0-9.]+\s+-?[0-9.]+\s+-?[0-9.]+ \((MET|VIOLATED)\)$} $line \
          -> endpoint]} {
        lappend listed $endpoint
        continue
      }
      if {[regexp {^(\S+) \((input|output)\)\s+-?[0-9.]+\s+-?[0-9.]+\s+-?[0-9.]+ \((MET|VIOLATED)\)$} \
          $line -> endpoint]} {
        lappend listed $endpoint
        continue
      }
      fail "$from to $to: unparsed report line '$line'"
    }
    close $handle

    set path_ends [find_timing_paths -path_delay max -from [get_clocks $from] \
      -to [get_clocks $to] -group_path_count 1000000 -endpoint_path_count 1]
    if {[llength $path_ends] != [llength $listed]} {
      fail "$from to $to: the report lists [llength $listed] endpoints, the timer [llength $path_ends]"
    }

    foreach path_end $path_ends {
      set pin [get_property $path_end endpoint]
      set pin_name [get_full_name $pin]
      set port [get_ports -quiet $pin_name]
      if {[llength $port] == 0} {
        set cell_name [get_full_name [get_cells -of_objects $pin]]
      } else {
        set cell_name ""
      }

      if {[regexp {^g_(ingress|egress)\[[0-3]\]\.u_crossing\..*\.first_stage} $cell_name]} {
        # First stage: one launching flop and buffers in its whole fan-in
        incr first_stage_count
        set launches {}
        foreach cell [get_fanin -to $pin -flat -only_cells] {
          set name [get_full_name $cell]
          if {$name eq $cell_name} {
            continue
          }
          set master [get_property $cell ref_name]
          if {[dict exists $register_names $name]} {
            lappend launches $name
          } elseif {![string match sg13g2_buf_* $master]} {
            fail "$from to $to: $master $name in front of first stage $pin_name"
          }
        }
        foreach start [get_fanin -to $pin -flat -startpoints_only] {
          if {[llength [get_ports -quiet [get_full_name $start]]] > 0} {
            fail "$from to $to: port [get_full_name $start] reaches first stage $pin_name"
          }
        }
        if {[llength $launches] != 1} {
          fail "$from to $to: first stage $pin_name has [llength $launches] launching flops"
        }
        continue
      }

      # Reader of FIFO storage
      incr reader_count
      if {$cell_name eq "" && (![string match ingress* $pin_name] ||
          [get_property $port direction] ne "output")} {
        fail "$from to $to: endpoint at port $pin_name"
        continue
      }
      set storage_starts 0
      foreach start [get_fanin -to $pin -flat -startpoints_only] {
        set start_name [get_full_name $start]
        if {[llength [get_ports -quiet $start_name]] > 0} {
          if {[port_clock $start_name] eq $from} {
            fail "$from to $to: input $start_name reaches $pin_name"
          }
          continue
        }
        set start_cell [get_full_name [get_cells -of_objects $start]]
        if {![dict exists $from_register_names $start_cell]} {
          continue
        }
        if {[storage_reader_clock $start_cell] ne $to} {
          fail "$from to $to: $start_cell reaches $pin_name, which is neither a first stage nor\
            a reader of its FIFO"
        } else {
          incr storage_starts
        }
      }
      if {$storage_starts == 0} {
        fail "$from to $to: no storage flop of $from found in front of $pin_name"
      }
    }
  }
}

# Timing per clock
# Synthesis leaves flop outputs and selects driving hundreds of pins, so, as make synth does, we
# swap its buffers for the fanout trees of repair_design -pre_placement before timing. Wires
# are not modelled.
remove_buffers
repair_design -pre_placement

# Worst setup and hold slack of the paths that each clock captures, unconstrained paths aside
section "worst slack per capturing clock, slow corner, no wires"
puts [format "%-14s %10s %10s %10s" clock period/ns setup/ns hold/ns]
foreach clock $clock_names {
  set slacks {}
  foreach delay {max min} {
    set ends [find_timing_paths -to [get_clocks $clock] -path_delay $delay -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts "ERROR: no $delay path captured by $clock"
      exit 1
    }
    lappend slacks [get_property [lindex $ends 0] slack]
  }
  puts [format "%-14s %10.2f %10.3f %10.3f" $clock [get_property [get_clocks $clock] period] \
    {*}$slacks]
}

foreach clock $clock_names {
  section "worst setup path captured by $clock"
  report_checks -path_delay max -to [get_clocks $clock] -format full -digits 3
}
section "worst hold path"
report_checks -path_delay min -format full -digits 3

section "crossing audit"
puts "clock pairs $pair_count, first stage endpoints $first_stage_count,\
  FIFO reader endpoints $reader_count"
if {$pair_count != 72 || $first_stage_count == 0 || $reader_count == 0} {
  fail "the audit saw no crossings to judge"
}
if {$failures == 0} {
  puts "AUDIT PASS"
} else {
  puts "AUDIT FAIL: $failures findings"
}
exit 0

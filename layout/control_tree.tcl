# Clock and clear pins of every register and macro must reach their port, or
# the reset synchronizer for clears, through buffers and inverters alone.
# Returns the number of pins that do not, and lists the first few. The
# synchronizer is a module of its own in the netlist, so its cells are named
# u_reset_sync/.. after the layout has flattened it. The router's buffers on
# the synchronized reset can get that name too, so only a register there
# counts as the synchronizer.

proc control_tree_source {net} {
  global control_tree_memo
  set name [$net getName]
  if {[dict exists $control_tree_memo $name]} {
    return [dict get $control_tree_memo $name]
  }
  set source "undriven"
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] eq "INPUT"} {
      set source "port:[$bterm getName]"
    }
  }
  if {$source eq "undriven"} {
    foreach iterm [$net getITerms] {
      if {![$iterm isOutputSignal]} {
        continue
      }
      set inst [$iterm getInst]
      set master [[$inst getMaster] getName]
      if {[regexp {^TIE(HI|LO)} $master]} {
        set source "constant"
      } elseif {[regexp {^DFF} $master] && [string match "*u_reset_sync\[./\]*" [$inst getName]]} {
        set source "synchronizer"
      } elseif {[regexp {^(BUF|INV|HB|CKINV)} $master]} {
        set source "logic:[$inst getName]"
        foreach input [$inst getITerms] {
          if {[$input isInputSignal] && [$input getNet] ne "NULL"} {
            set source [control_tree_source [$input getNet]]
          }
        }
      } else {
        set source "logic:[$inst getName]"
      }
    }
  }
  dict set control_tree_memo $name $source
  return $source
}

proc check_control_tree {clock_port reset_port} {
  global control_tree_memo
  set control_tree_memo [dict create]
  set faults 0
  foreach inst [[ord::get_db_block] getInsts] {
    foreach iterm [$inst getITerms] {
      set pin [[$iterm getMTerm] getName]
      if {$pin in {CLK clk}} {
        set allowed [list "port:$clock_port"]
      } elseif {$pin in {RESETN SETN}} {
        set allowed [list synchronizer constant]
        if {[string match "*u_reset_sync\[./\]*" [$inst getName]]} {
          lappend allowed "port:$reset_port"
        }
      } else {
        continue
      }
      set net [$iterm getNet]
      set source [expr {$net eq "NULL" ? "undriven" : [control_tree_source $net]}]
      if {$source ni $allowed} {
        if {$faults < 10} {
          puts "control tree: [$inst getName]/$pin comes from $source"
        }
        incr faults
      }
    }
  }
  return $faults
}

# =============================================================================
# body_only.tcl : body logic of a unit without its hard blocks
# =============================================================================
# Runs before the floorplan of a body run. Each hard block is removed, and
# every net that joined one to the body becomes a port of the run, an output
# where the body drives it and an input where a block did. Wires between two
# blocks leave the run. The constraints are read again from the copy of the
# source file in the run (not from the written SDC, which names the old ports
# alone) so that the new ports get the budgets of every other port.

set block [ord::get_db_block]

set hard_insts [list]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "BLOCK" && ![string match fake* [$master getName]]} {
    lappend hard_insts $inst
  }
}
if {[llength $hard_insts] == 0} {
  error "body_only: no hard block in $::env(DESIGN_NAME)"
}

# nets at the blocks, power left out
set block_nets [dict create]
foreach inst $hard_insts {
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net eq "NULL" || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    dict set block_nets [$net getName] $net
  }
}
foreach inst $hard_insts {
  odb::dbInst_destroy $inst
}

set inputs 0
set outputs 0
dict for {name net} $block_nets {
  if {[llength [$net getBTerms]] > 0 || [llength [$net getITerms]] == 0} {
    continue
  }
  set driven 0
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      set driven 1
    }
  }
  set bterm [odb::dbBTerm_create $net "hard.$name"]
  if {$driven} {
    $bterm setIoType OUTPUT
    incr outputs
  } else {
    $bterm setIoType INPUT
    incr inputs
  }
}
puts "body_only: [llength $hard_insts] blocks removed, $inputs inputs and $outputs outputs added"

read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

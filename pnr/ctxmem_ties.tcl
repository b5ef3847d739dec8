# One tie cell per macro and value on the register-file pins of cs_ctxmem
#
# The flow's tie repair gives every load a tie cell of its own, which makes
# the 64 write-mask pins of each macro (and the data pins of the unused width)
# as many short nets into its pin edge. On one net these pins can share a
# single spine beside the edge, so we keep the first tie cell of each value
# and move the other tied pins of its macro onto its net.

set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros $inst
  }
}

set removed 0
foreach inst $macros {
  array unset kept
  foreach iterm [$inst getITerms] {
    if {[$iterm getIoType] ne "INPUT"} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL" || [llength [$net getITerms]] != 2} {
      continue
    }

    # Tie cell that drives this pin alone
    set tie ""
    foreach net_iterm [$net getITerms] {
      set driver [$net_iterm getInst]
      if {$driver ne $inst && [string match {TIE*} [[$driver getMaster] getName]]} {
        set tie $driver
      }
    }
    if {$tie eq ""} {
      continue
    }

    set value [[$tie getMaster] getName]
    if {![info exists kept($value)]} {
      set kept($value) $net
      continue
    }
    $iterm disconnect
    odb::dbInst_destroy $tie
    odb::dbNet_destroy $net
    $iterm connect $kept($value)
    incr removed
  }

  # Repair would otherwise share these tie cells between neighbouring macros
  foreach value [array names kept] {
    set_dont_touch [get_nets [$kept($value) getName]]
  }
}
puts "ctxmem_ties: removed $removed tie cells of macro pins"

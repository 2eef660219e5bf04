# Elaborates brio_ports through read_slang in every configuration of the sets that the Makefile
# passes in ELAB_SETS, failing on a latch, a combinational loop, an undriven or a multiply
# driven net, or a bank count other than the configuration's. This process takes every
# ELAB_PARTS-th configuration, starting at ELAB_PART.
yosys -import

# ELAB_SETS: sets separated by ';', each a name and words NAME=v1,v2,... naming parameters of
# brio_ports_cfg, or NAME:NAME=v:v,... whose values go together in pairs; a set is every
# combination of its lists, the other parameters at default.
proc expand {fields} {
  set configs [list {}]
  foreach field $fields {
    lassign [split $field =] names values
    set names [split $names :]
    set next {}
    foreach config $configs {
      foreach value [split $values ,] {
        set parts [split $value :]
        if {[llength $parts] != [llength $names]} {
          error "elab: $field: value $value does not give one part for each of $names"
        }
        set entry $config
        foreach name $names part $parts {
          lappend entry $name [expr {$part}]
        }
        lappend next $entry
      }
    }
    set configs $next
  }
  return $configs
}

# The SRAM macro is a black box from its Liberty file, read once and restored for every
# configuration; a missing file stops every part here.
read_liberty -lib $::env(ELAB_SRAM_LIB)
design -save macros

set index 0
set configs 0
foreach set_text [split $::env(ELAB_SETS) ";"] {
  set fields [lassign $set_text set_name]
  foreach config [expand $fields] {
    if {[incr index] % $::env(ELAB_PARTS) != $::env(ELAB_PART)} {
      continue
    }
    set overrides {}
    set name "set=$set_name"
    dict for {param value} $config {
      lappend overrides -G $param=$value
      append name " [string tolower $param]=$value"
    }
    set banks [expr {[dict exists $config PMEM_BANKS] ? [dict get $config PMEM_BANKS] : 0}]
    design -load macros
    log -stdout "ELAB $name"
    read_slang -D SYNTHESIS -f rtl/brio_ports.f tests/elab/brio_ports_cfg.sv \
      --top brio_ports_cfg {*}$overrides
    hierarchy -check -top brio_ports_cfg
    yosys proc
    flatten
    opt_clean
    check -assert
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    select -assert-count $banks t:$::env(ELAB_SRAM_CELL)
    log -stdout "ELAB_OK $name"
    incr configs
  }
}
log -stdout "ELAB_DONE part=$::env(ELAB_PART) configurations=$configs"

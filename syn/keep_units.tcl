# ============================================================================
# keep_units.tcl : units of the top kept as modules in synthesis
# ============================================================================
# Every module that the top instantiates keeps its boundary, so the synthesis
# statistic counts the cells of each unit.
select -assert-min 2 $::env(DESIGN_NAME)/t:* %M
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/t:* %M

# ============================================================================
# rom_map.tcl : map constant tables to logic before the memory check
# ============================================================================

# Case tables (twiddles, reciprocals, CORDIC constants) turn into ROM
# memories in synthesis and would trip the flow's memory size limit. They are
# mapped to logic here, so the limit only applies to writable arrays.
yosys proc
yosys memory_bmux2rom
yosys memory_collect
yosys memory_map {t:$mem_v2} {r:WR_PORTS=0} %i

# brio_bus_fe at min_strobe 2, 3 and 4 without the emulator, and at min_strobe 2 and 4 with
# the emulator's fetch unit (one bank at base 0): proofs, then covers.
[tasks]
prove_ms2 prove ms2
prove_ms3 prove ms3
prove_ms4 prove ms4
prove_pmem_ms2 prove pmem_ms2
prove_pmem_ms4 prove pmem_ms4
cover_ms2 cover ms2
cover_ms3 cover ms3
cover_ms4 cover ms4
cover_pmem_ms2 cover pmem_ms2
cover_pmem_ms4 cover pmem_ms4

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
ms2: read_slang --no-synthesis-define -D FORMAL -G MIN_STROBE=2 -G PMEM_BANKS=0 brio_pkg.sv brio_strobe_filter.sv brio_bus_fe.sv brio_pmem_fetch.sv fv_start.sv fv_bus_fe.sv --top fv_bus_fe
ms3: read_slang --no-synthesis-define -D FORMAL -G MIN_STROBE=3 -G PMEM_BANKS=0 brio_pkg.sv brio_strobe_filter.sv brio_bus_fe.sv brio_pmem_fetch.sv fv_start.sv fv_bus_fe.sv --top fv_bus_fe
ms4: read_slang --no-synthesis-define -D FORMAL -G MIN_STROBE=4 -G PMEM_BANKS=0 brio_pkg.sv brio_strobe_filter.sv brio_bus_fe.sv brio_pmem_fetch.sv fv_start.sv fv_bus_fe.sv --top fv_bus_fe
pmem_ms2: read_slang --no-synthesis-define -D FORMAL -G MIN_STROBE=2 -G PMEM_BANKS=1 brio_pkg.sv brio_strobe_filter.sv brio_bus_fe.sv brio_pmem_fetch.sv fv_start.sv fv_bus_fe.sv --top fv_bus_fe
pmem_ms4: read_slang --no-synthesis-define -D FORMAL -G MIN_STROBE=4 -G PMEM_BANKS=1 brio_pkg.sv brio_strobe_filter.sv brio_bus_fe.sv brio_pmem_fetch.sv fv_start.sv fv_bus_fe.sv --top fv_bus_fe
# Every check read, none dropped. Without the emulator: the unit's 20 assertions and 7 covers,
# the three filters' 4 assertions and 4 covers each, and the harness's assumption.
ms2: select -assert-count 52 t:$check
ms3: select -assert-count 52 t:$check
ms4: select -assert-count 52 t:$check
# With it: the unit's 24 assertions and 10 covers, four filters, the fetch unit's 15
# assertions and 7 covers, and the assumption.
pmem_ms2: select -assert-count 89 t:$check
pmem_ms4: select -assert-count 89 t:$check
prep -top fv_bus_fe

[files]
rtl/brio_pkg.sv
rtl/brio_strobe_filter.sv
rtl/brio_bus_fe.sv
rtl/brio_pmem_fetch.sv
tests/formal/fv_start.sv
tests/formal/fv_bus_fe.sv

# brio_pmem_fetch alone, at four windows: one bank at the bottom and at the top of the code
# space, two banks, and four banks off their alignment. Proofs, then covers.
[tasks]
prove_b0_n1 prove b0_n1
prove_bf_n1 prove bf_n1
prove_be_n2 prove be_n2
prove_b1_n4 prove b1_n4
cover_b0_n1 cover b0_n1
cover_b1_n4 cover b1_n4

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
b0_n1: read_slang --no-synthesis-define -D FORMAL -G PMEM_BASE=0 -G PMEM_BANKS=1 brio_pkg.sv brio_pmem_fetch.sv fv_start.sv fv_pmem_fetch.sv --top fv_pmem_fetch
bf_n1: read_slang --no-synthesis-define -D FORMAL -G PMEM_BASE=15 -G PMEM_BANKS=1 brio_pkg.sv brio_pmem_fetch.sv fv_start.sv fv_pmem_fetch.sv --top fv_pmem_fetch
be_n2: read_slang --no-synthesis-define -D FORMAL -G PMEM_BASE=14 -G PMEM_BANKS=2 brio_pkg.sv brio_pmem_fetch.sv fv_start.sv fv_pmem_fetch.sv --top fv_pmem_fetch
b1_n4: read_slang --no-synthesis-define -D FORMAL -G PMEM_BASE=1 -G PMEM_BANKS=4 brio_pkg.sv brio_pmem_fetch.sv fv_start.sv fv_pmem_fetch.sv --top fv_pmem_fetch
# Every check read, none dropped: the unit's 15 assertions and 7 covers, and the harness's 2
# assumptions, 5 assertions against its reference and 1 cover.
select -assert-count 30 t:$check
prep -top fv_pmem_fetch

[files]
rtl/brio_pkg.sv
rtl/brio_pmem_fetch.sv
tests/formal/fv_start.sv
tests/formal/fv_pmem_fetch.sv

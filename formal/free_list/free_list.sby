[tasks]
arrivals pdr
arrivals_late pdr
queue
spare
cover

[options]
pdr: mode prove
queue: mode prove
queue: depth 2
spare: mode prove
spare: depth 2
cover: mode cover
cover: depth 16
multiclock off

[engines]
pdr: abc pdr
queue: smtbmc bitwuzla
spare: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
arrivals: read_slang -DFORMAL -DCHECK_ARRIVALS -I . --top fv_free_list tul_pkg.sv tul_buf_pkg.sv tul_ram_2p.sv fakeregfile_128x64.sv tul_buf_free_list.sv fv_free_list.sv
arrivals_late: read_slang -DFORMAL -DCHECK_ARRIVALS -G DropReturnMax=10 -I . --top fv_free_list tul_pkg.sv tul_buf_pkg.sv tul_ram_2p.sv fakeregfile_128x64.sv tul_buf_free_list.sv fv_free_list.sv
queue: read_slang -DFORMAL -DCHECK_QUEUE -I . --top fv_free_list tul_pkg.sv tul_buf_pkg.sv tul_ram_2p.sv fakeregfile_128x64.sv tul_buf_free_list.sv fv_free_list.sv
spare: read_slang -DFORMAL -DCHECK_SPARE -I . --top fv_free_list tul_pkg.sv tul_buf_pkg.sv tul_ram_2p.sv fakeregfile_128x64.sv tul_buf_free_list.sv fv_free_list.sv
cover: read_slang -DFORMAL -I . --top fv_free_list tul_pkg.sv tul_buf_pkg.sv tul_ram_2p.sv fakeregfile_128x64.sv tul_buf_free_list.sv fv_free_list.sv
prep -top fv_free_list

[files]
../../rtl/tul_assert.svh
../../rtl/tul_pkg.sv
../../rtl/tul_buf_pkg.sv
../../rtl/tul_ram_2p.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/tul_buf_free_list.sv
fv_free_list.sv

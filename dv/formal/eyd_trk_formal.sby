[tasks]
order
order_deep
order_cover
bound
order_vic
name
wake
rsp
bmc
cover
life_parts
life

[options]
order: mode prove
order_deep: mode bmc
order_deep: depth 20
order_cover: mode cover
order_cover: depth 20
bound: mode bmc
bound: depth 24
order_vic: mode prove
name: mode prove
wake: mode prove
rsp: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 14
life_parts: mode prove
life: mode prove
life: depth 4

[engines]
order: abc pdr
order_deep: smtbmc bitwuzla
order_cover: smtbmc yices
bound: smtbmc bitwuzla
order_vic: abc pdr
name: abc pdr
wake: abc pdr
rsp: abc pdr
bmc: abc bmc3
cover: smtbmc yices
life_parts: abc scorr; dc2; pdr
life: smtbmc yices

[script]
order: read_slang -D FORMAL --top eyd_trk_formal -G Slots=2 -G Timeout=2 -G Visits=2 -G PipeMax=3 -G FenceHold=0 -G Budget=2 -G Victims=0 -G Check=1 -F trk_small_files.f
order_deep: read_slang -D FORMAL --top eyd_trk_formal -G Slots=3 -G Timeout=1 -G Budget=3 -G Check=1 -F trk_small_files.f
order_cover: read_slang -D FORMAL --top eyd_trk_formal -G Slots=3 -G Timeout=1 -G Budget=3 -G Check=0 -G MetCover=1 -F trk_small_files.f
bound: read_slang -D FORMAL --top eyd_trk_formal -G Slots=3 -G Timeout=1 -G SendMax=1 -G PipeMax=2 -G FillMax=1 -G ResMax=1 -G Visits=2 -G ReadyGap=0 -G Stray=0 -G Stalls=0 -G Budget=3 -G Check=12 -F trk_small_files.f
order_vic: read_slang -D FORMAL --top eyd_trk_formal -G FenceHold=0 -G Budget=2 -G Victims=1 -G Check=1 -F trk_files.f
name: read_slang -D FORMAL --top eyd_trk_formal -G FenceHold=0 -G Budget=2 -G Victims=0 -G Check=2 -F trk_files.f
wake: read_slang -D FORMAL --top eyd_trk_formal -G Budget=2 -G Victims=0 -G Check=4 -F trk_files.f
rsp: read_slang -D FORMAL --top eyd_trk_formal -G Budget=2 -G Victims=0 -G Check=8 -F trk_files.f
bmc: read_slang -D FORMAL --top eyd_trk_formal -G Budget=0 -G Check=15 -F trk_files.f
cover: read_slang -D FORMAL --top eyd_trk_formal -G Budget=3 -G Check=0 -F trk_files.f
life_parts: read_slang -D FORMAL --top eyd_trk_formal -G Slots=2 -G Timeout=1 -G SendMax=1 -G PipeMax=2 -G FillMax=1 -G ResMax=1 -G Visits=2 -G ReadyGap=0 -G Stray=0 -G Stalls=0 -G Budget=0 -G Check=15 -F trk_tiny_files.f
life: read_slang -D FORMAL --top eyd_trk_formal -G Slots=2 -G Timeout=1 -G SendMax=1 -G PipeMax=2 -G FillMax=1 -G ResMax=1 -G Visits=2 -G ReadyGap=0 -G Stray=0 -G Stalls=0 -G Budget=0 -G Check=48 -G Assume=15 -F trk_tiny_files.f
prep -top eyd_trk_formal

[files]
../../build/formal/trk_files.f
../../build/formal/trk_small_files.f
../../build/formal/trk_tiny_files.f

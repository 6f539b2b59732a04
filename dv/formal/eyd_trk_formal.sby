[tasks]
order
order_vic
name
wake
rsp
life
bmc
cover

[options]
order: mode prove
order_vic: mode prove
name: mode prove
wake: mode prove
rsp: mode prove
life: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 14

[engines]
order: abc pdr
order_vic: abc pdr
name: abc pdr
wake: abc pdr
rsp: abc pdr
life: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D FORMAL --top eyd_trk_formal -G Bound=6 -G LifeBound=120 -G Timeout=2 -G Visits=2 -G PipeMax=3 -G FenceHold=0 -G Budget=2 -G Victims=0 -G Check=1 -F trk_files.f
order_vic: read_slang -D FORMAL --top eyd_trk_formal -G FenceHold=0 -G Budget=2 -G Victims=1 -G Check=1 -F trk_files.f
name: read_slang -D FORMAL --top eyd_trk_formal -G FenceHold=0 -G Budget=2 -G Victims=0 -G Check=2 -F trk_files.f
wake: read_slang -D FORMAL --top eyd_trk_formal -G Budget=2 -G Victims=0 -G Check=4 -F trk_files.f
rsp: read_slang -D FORMAL --top eyd_trk_formal -G Budget=2 -G Victims=0 -G Check=8 -F trk_files.f
life: read_slang -D FORMAL --top eyd_trk_formal -G Budget=2 -G Victims=0 -G Check=16 -F trk_files.f
bmc: read_slang -D FORMAL --top eyd_trk_formal -G Budget=0 -G Check=31 -F trk_files.f
cover: read_slang -D FORMAL --top eyd_trk_formal -G Budget=3 -G Check=0 -F trk_files.f
prep -top eyd_trk_formal

[files]
../../build/formal/trk_files.f

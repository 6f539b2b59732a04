[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 15

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --top eyd_trk_formal -G Budget=2 -G Stray=0 -G Stalls=0 -G Eager=1 -G Bound=6 -F files.f
prep -top eyd_trk_formal

[files]
../../build/mut/formal/files.f

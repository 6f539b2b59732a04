[tasks]
d2
d3
d4

[options]
mode prove

[engines]
abc pdr

[script]
d2: read_slang -D FORMAL --top eyd_fifo_peek_formal -G Depth=2 -F peek_files.f
d3: read_slang -D FORMAL --top eyd_fifo_peek_formal -G Depth=3 -F peek_files.f
d4: read_slang -D FORMAL --top eyd_fifo_peek_formal -G Depth=4 -F peek_files.f
prep -top eyd_fifo_peek_formal

[files]
../../build/formal/peek_files.f

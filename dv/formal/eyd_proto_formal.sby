[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top eyd_proto_formal -F proto_files.f
prep -top eyd_proto_formal

[files]
../../build/formal/proto_files.f

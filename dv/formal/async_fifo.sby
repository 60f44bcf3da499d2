# Unbounded proofs (abc pdr) of the asynchronous FIFO at 4 entries of 2 bits, with both
# clocks free and no fairness assumed. The order task proves order, loss, duplication,
# fill and emptying. The time task bounds an emptying to 12 rounds of both clocks.
[tasks]
order
time

[options]
mode prove
multiclock on
timeout 600

[engines]
abc pdr

[script]
order: read_slang -D FORMAL -I . --top bdf_async_fifo_formal bdf_sync.v bdf_async_fifo.v bdf_async_fifo_formal.sv
time: read_slang -D FORMAL -D EMPTY_TIME -I . --top bdf_async_fifo_formal bdf_sync.v bdf_async_fifo.v bdf_async_fifo_formal.sv
prep -top bdf_async_fifo_formal

[files]
../../rtl/tech/bdf_sync.v
../../rtl/bdf_async_fifo.v
bdf_async_fifo_formal.sv

# Memory Library Unit Tests

## 1 Units

The memory library holds the single-port SRAM wrapper, the (72,64) Hsiao SECDED encoder and decoder, the flop FIFO, the reset synchronizer, the weight stream FIFO and the banked buffers. The timing that the tests rely on is listed below.

| Module | Behaviour checked |
|---|---|
| gn_sram_1rw | Read data one cycle after `ce_i` with `we_i` low. Sizes without a fakeram7 macro fail elaboration. |
| gn_secded_enc, gn_secded_dec | Combinational. Any single flip of the 72 bits is corrected, any double flip is flagged. |
| gn_fifo | `in_ready_o` while not full, `out_valid_o` while not empty, `clear_i` empties it in one cycle. A stalled producer must hold valid and payload unless `clear_i` is asserted, and assertions check this. |
| gn_wfifo | Writes are taken on even cycles after reset and reads on odd cycles. Read data, the count of corrected lanes and the double-error flag appear one cycle after the read grant. |
| gn_bankbuf, gn_abuf, gn_accbuf | A port takes a request while its entry is empty, and a priority port only while no bank writes back a read-modify-write. A request is granted in the cycle it is taken if its banks are free and otherwise waits in the entry. Read data appears three cycles after the grant, and so does the count of corrected lanes. A write with a partial lane mask in a bank holds that bank for two cycles, and so does a scrub. Grants follow the arbitration of the microarchitecture (section 7.2): priority ports in order, queued scrubs, then the round-robin requests in port order, where the oldest claims its banks from every other and each claims its banks from younger requests of its own row. |

A wait is counted from the first cycle that a request is at its port with the entry of the port empty, up to its grant.

The banked buffer drives one shared response register to every port. Only the banks named in a port's request carry its data, and the ECC flags of a response cover only those banks.

The tests build the buffers and the weight FIFO with `EccBits` set to 6, so the count output carries the full count of corrected lanes. The accumulator buffer is built with the 13 ports of the PU, of which the first 8 are priority ports.

The weight FIFO pairs each data macro with its own fakeram7_256x32 check macro, of which the low 64 words are used. A single check macro cannot serve a read that addresses every data macro at a different row.

## 2 Running

`make test-mem` builds every testbench into `build/mem/` and runs it with `+verilator+rand+reset+2` and a fixed seed. Each test prints a final line `N passed, N failed` and exits non-zero on any failure. Design assertions are counted as failures rather than stopping the run.

Bit errors are injected through VPI into the `mem` array of the behavioural macro model. The configuration file `mem_public.vlt` makes that array visible to the testbench, so the design itself has no injection port.

## 3 Tests

Each test is checked against a C++ model that is written independently of the RTL.

| Test | Top | Stimulus | Checks |
|---|---|---|---|
| secded | gn_mem_secded_tb | 2,000 clean words, all 72 single flips on 200 words, all 2,556 double flips on 8 words | Check bits against a model of the column table, corrected data, flags |
| fifo | gn_mem_fifo_tb | Depths 5 and 1, random valid and ready, random `clear_i`, resets in mid-traffic | Head data, count, ready and valid against a queue model |
| wfifo | gn_wfifo | Panel tiles for four, two and one panels per tile, a read of six corrected lanes in three words, random rotation and per-macro rows, random release, a phase that keeps the FIFO full, `clear_i` and reset in mid-traffic, single and double errors | Data, count of corrected lanes, double flag, `rd_seq_o`, `row_valid_o`, slot of every ready, sustained rate |
| abuf | gn_abuf, 3 round-robin ports | Streams on port 0, the worst cases of the arbiter, a write waiting in its entry and a later read of its row on another port, corrected lanes in one word and in four words read by two ports in one cycle, read twice and read after the scrub, partial writes over corrected lanes, random reads and whole or partial writes on all ports, single and double errors, reset in mid-traffic | Every ready against an entry, arbiter and scrub model, which checks each grant in the cycle after it, longest wait against the bound, data, flags, count of corrected lanes, latency, rate |
| accbuf | gn_accbuf, 8 priority and 5 round-robin ports | As abuf, and the worst cases with an output-stationary drain of 32 rows and with input-stationary drains on the priority ports | As abuf |
| badsize | gn_mem_badsize_tb | SRAM wrapper of 100 x 40 bits, with and without `SYNTHESIS`, in Verilator and slang | Elaboration fails with the size error |

## 4 Results

The following figures were measured by `make test-mem`.

| Test | Result |
|---|---|
| secded | 38,850 passed, 0 failed |
| fifo | 796,996 passed, 0 failed |
| wfifo | 572,603 passed, 0 failed. 128 B/cycle in and 128 B/cycle out over 10,000 cycles. One read of six corrected lanes counted 6 |
| abuf | 732,632 passed, 0 failed. One full-row read or whole-word write per cycle (256 B/cycle), one partial write every two cycles. Longest round-robin wait 5 cycles (bound 5). Four corrected lanes of one read counted 4, five lanes read twice by two ports counted 5 |
| accbuf | 2,904,174 passed, 0 failed. Longest round-robin wait 9 cycles (bound 9), 41 with a 32-row drain (bound 41), 21 with input-stationary drains (bound 21), longest priority wait 0 |
| badsize | 4 passed, 0 failed |

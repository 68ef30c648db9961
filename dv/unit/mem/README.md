# Memory Library Unit Tests

## 1 Units

The memory library holds the single-port SRAM wrapper, the (72,64) Hsiao SECDED encoder and decoder, the flop FIFO, the reset synchronizer, the weight stream FIFO and the banked buffers. The timing that the tests rely on is listed below.

| Module | Behaviour checked |
|---|---|
| gn_sram_1rw | Read data one cycle after `ce_i` with `we_i` low. Sizes without a fakeram7 macro fail elaboration. |
| gn_secded_enc, gn_secded_dec | Combinational. Any single flip of the 72 bits is corrected, any double flip is flagged. |
| gn_fifo | `in_ready_o` while not full, `out_valid_o` while not empty, `clear_i` empties it in one cycle. A stalled producer must hold valid and payload unless `clear_i` is asserted, and assertions check this. |
| gn_wfifo | Writes are taken on even cycles after reset and reads on odd cycles. Read data and ECC flags appear one cycle after the read grant. |
| gn_bankbuf, gn_abuf, gn_accbuf | Read data appears three cycles after the grant. A write with a partial lane mask in a bank holds that bank for two cycles. |

The banked buffer drives one shared response register to every port. Only the banks named in a port's request carry its data, and the ECC flags of a response cover only those banks.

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
| wfifo | gn_wfifo | Panel tiles for four, two and one panels per tile, random rotation and per-macro rows, random release, a phase that keeps the FIFO full, `clear_i` and reset in mid-traffic, single and double errors | Data, ECC flags, `rd_seq_o`, `row_valid_o`, slot of every ready, sustained rate |
| abuf | gn_abuf, 3 ports | Streams on port 0, random reads and whole or partial writes on all ports, single and double errors, reset in mid-traffic | Every grant against a fixed-priority model, data, flags, `ecc_corrected_o`, latency, rate |
| accbuf | gn_accbuf, 5 ports | As abuf | As abuf |
| badsize | gn_mem_badsize_tb | SRAM wrapper of 100 x 40 bits, with and without `SYNTHESIS`, in Verilator and slang | Elaboration fails with the size error |

## 4 Results

The following figures were measured by `make test-mem`.

| Test | Result |
|---|---|
| secded | 38,850 passed, 0 failed |
| fifo | 796,996 passed, 0 failed |
| wfifo | 572,432 passed, 0 failed. 128 B/cycle in and 128 B/cycle out over 10,000 cycles |
| abuf | 668,545 passed, 0 failed. One full-row read or whole-word write per cycle (256 B/cycle), one partial write every two cycles |
| accbuf | 1,011,421 passed, 0 failed |
| badsize | 4 passed, 0 failed |

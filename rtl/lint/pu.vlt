`verilator_config
// disable iff in the assertions samples the reset, the logic uses it only asynchronously
lint_off -rule SYNCASYNCNET -file "*/gn_seq*.sv"
lint_off -rule SYNCASYNCNET -file "*/gn_pu.sv"
// loop and FIFO outputs that a client does not need are left open
lint_off -rule PINCONNECTEMPTY -file "*/gn_seq*.sv"
// every sub-block reads only the job fields of its own step
lint_off -rule UNUSEDSIGNAL -file "*/gn_seq_*.sv" -match "*'job_i'*"
// write-only buffer clients have no read response, corrected errors are counted by the buffer
lint_off -rule UNUSEDSIGNAL -file "*/gn_seq.sv" -match "*'acc_rsp_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/gn_pu.sv" -match "*'a*_rsp_*'*"
// the write engine takes the packed bytes, rows past M are skipped by row number
lint_off -rule UNUSEDSIGNAL -file "*/gn_pu.sv" -match "*'vec_out_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/gn_pu.sv" -match "*'vec_out_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*/gn_pu.sv" -match "*'res_mask'*"
// the GEMM and collective item registers hold the VECTOR part of the work item unread
lint_off -rule UNUSEDSIGNAL -file "*/gn_seq_ctl.sv" -match "*'work_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/gn_pu_coll.sv" -match "*'work_q'*"

`verilator_config

// The package states the whole format, so some constants and function
// argument bits are used only by the testbench or by later units.
lint_off -rule UNUSEDPARAM -file "*/bat_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bat_pkg.sv"

// The counter placement is one table, and each function reads the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*/bat_stats_pkg.sv"

// Without the allocator nothing takes bat_grant's allocator ready.
lint_off -rule UNUSEDSIGNAL -file "*/bat_olt.sv" -match "*dba_req_ready*"

// Without the statistics unit nothing takes the per-link events, the
// statistics command or the MIB window requests.
lint_off -rule UNUSEDSIGNAL -file "*/bat_olt.sv" -match "*link_*"
lint_off -rule UNUSEDSIGNAL -file "*/bat_olt.sv" -match "*stats_cmd*"
lint_off -rule UNUSEDSIGNAL -file "*/bat_olt.sv" -match "*stats_host*"

// Without the allocator nothing takes the LLID_CFG writes.
lint_off -rule UNUSEDSIGNAL -file "*/bat_olt.sv" -match "*cfg_wr*"

// Without the allocator nothing takes the LLIDs' FEC bits, which only size
// 1G grants.
lint_off -rule UNUSEDSIGNAL -file "*/bat_olt.sv" -match "*llid_fec*"

// The 1G package states the line code and every link of the 1G path, and
// each unit reads the part it needs.
lint_off -rule UNUSEDPARAM -file "*/bat_us1g_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bat_us1g_pkg.sv"

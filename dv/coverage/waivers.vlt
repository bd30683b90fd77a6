`verilator_config
// Coverage exclusions. Each names the files or lines and the reason.

// Testbench modules and the formal harnesses run by the SVA unit tests are not product RTL.
// This drops their line and branch points only. The cover properties of dv/coverage are still
// counted, and dv/coverage/report.sh reads them by name.
coverage_off -file "dv/*"

// The SRAM models stand in for the ASAP7 macros and are replaced by them in the layout.
coverage_off -file "rtl/macros/*"

`verilator_config

// SHARED INCLUDES
// Every module body includes the shared constant files whole, so most of
// their localparams go unused in any one module. Verilator charges these to
// the including file, which is why the waiver names the RTL files and not
// the include files.
lint_off -rule UNUSEDPARAM -file "rtl/*"

// SRAM MACRO
// The macro is linted as its port list alone, so its outputs have no driver
// and its inputs no reader.
lint_off -file "build/macro/*"

// TONE RESET
// The synchronized tone reset clears the tone domain and is also passed into
// the controller domain through its own synchronizer, so it is meant to be
// both an asynchronous reset and synchronous data.
lint_off -rule SYNCASYNCNET -file "rtl/top/pmr_top.v" -match "*rst_tone_n*"

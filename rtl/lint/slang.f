// slang waivers, one reason each. They are all given here, on the command
// line, and none in an RTL source, so that the Verible formatter takes every
// source. Verilator's lint of the same builds still reports each unused net
// and port, and each one it accepts has a lint_off comment with its reason
// at that net.

// Every module includes all shared constants, so most go unused in any one
--suppress-warnings rtl/include/nbk_defs.vh

// rtl/common.f lists every wrapper, and a build need not use them all
-Wno-unused-def

// Status outputs of shared units that only a bound checker reads (FIFO
// levels and readies), and the buffer level and counter clear at the top
-Wno-unused-but-set-net

// The router takes the start-of-packet kind with the other start fields of
// its receivers but needs the kind only at the packet's end
-Wno-unused-port

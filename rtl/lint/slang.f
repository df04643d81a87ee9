// slang waivers, one reason each. A waiver for a few lines goes in the
// source, with its reason on the line above:
//   `pragma diagnostic push
//   `pragma diagnostic ignore="-Wunused-port"
//   ...
//   `pragma diagnostic pop

// Every module includes all shared constants, so most go unused in any one
--suppress-warnings rtl/include/nbk_defs.vh

// rtl/common.f lists every wrapper, and a build need not use them all
-Wno-unused-def

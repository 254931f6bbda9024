// Placeholder for the flow's VERILOG_FILES: the design is read through
// SYNTH_SLANG_ARGS (-F rtl/pyl2.f), which keeps the file list in one place.

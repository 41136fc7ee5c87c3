# slang options for both shipped builds. Unused and undriven signals are
# left to Verilator, whose waivers name each signal (verilator.vlt).
-Wextra
-Wpedantic
-Werror
--error-limit 0

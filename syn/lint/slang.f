// slang warning set for make lint. Width and sign conversions are left to
// Verilator's WIDTH checks.
-Wextra
-Werror

// A width cast is needed at some parameter values and is a no-op at others
-Wno-useless-cast

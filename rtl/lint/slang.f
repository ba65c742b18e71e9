// slang options for make lint, every waiver with its reason
-Wextra
-Werror

// unique case with a default arm is the house idiom, the default keeps X out of simulation
-Wno-case-redundant-default

// casts written for Verilator's width checks are often of the same type once parameters resolve
-Wno-useless-cast

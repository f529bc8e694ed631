// slang options for make lint

// Warn on more than the default set, and refuse every warning
-Wextra
-Werror

// A unique case keeps its default arm so that codes that are never reached still
// get a defined value in synthesis and a known value in simulation
-Wno-case-redundant-default

// Casts to a named width are needed in one build and redundant in the other,
// so the rule fires on parameterized code
-Wno-useless-cast

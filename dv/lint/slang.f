// ---------------------------------------------------------------------------
// slang.f : lint options and waivers of the shipped builds
// ---------------------------------------------------------------------------

// Macro models
// The simulation models of the PDK macros are not shipped and are not
// linted. The wrappers that instantiate them are.
--suppress-warnings */dv/macros/*

// ============================================================================
// slang.f : slang lint options and waivers
// ============================================================================

-Wextra

// Width casts such as FT_W'(1) are house style and keep Verilator's width
// checks quiet. slang calls such a cast useless wherever the width happens to
// be 32, the width of the int it converts.
-Wno-useless-cast

// A default in a unique case gives unreachable state encodings a safe next
// state, which the team keeps in every FSM.
-Wno-case-redundant-default

-Werror

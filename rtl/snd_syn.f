// ============================================================================
// snd_syn.f : synthesis build of the engine
// ============================================================================

// The synthesis build reads the RTL list as it stands. The synthesis tool
// defines SYNTHESIS, which maps large RAMs onto the platform macros.
-f rtl/snd_top.f

// =============================================================================
// slang.f : slang lint options and waivers, each with its reason
// =============================================================================

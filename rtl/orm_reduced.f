// =============================================================================
// orm_reduced.f : reduced design, same sources as the full size
// =============================================================================

+define+ORM_REDUCED
-f rtl/orm_full.f

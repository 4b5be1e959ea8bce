// Slang options for make lint: every warning is an error, less these
-Weverything
-Werror
--error-limit 0
// The shared package serves every unit, so one top uses part of it
-Wno-unused-package-parameter
-Wno-unused-package-subroutine
-Wno-unused-package-typedef
// The file list holds every module, and one top leaves the others unused
-Wno-unused-def
// A case on an enum may leave values to its default item
-Wno-case-enum-explicit
// An output left open is deliberate: it feeds a unit not built yet
-Wno-empty-output-connection

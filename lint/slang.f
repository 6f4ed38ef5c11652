// a cast to a width named by a build parameter is kept so the expression stays right in every build,
// even where the two widths agree in this one
-Wno-useless-cast

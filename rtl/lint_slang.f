// slang warning waivers, read by make lint
// Width casts in parameterized code are identity casts for some parameter values
-Wno-useless-cast

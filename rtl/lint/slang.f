// a cast that changes nothing at one parameter value is needed at others
-Wno-useless-cast

"""Reference model of the engine as software sees it."""
